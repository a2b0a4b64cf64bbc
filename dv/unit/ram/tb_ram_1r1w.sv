module tb_ram_1r1w;

  localparam int LANES = 5;
  localparam int SLOTS = 4;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 25000;
  localparam int WORDS = 13;

  // full sketch, layout sketch, formal sketch, full blacklist, formal blacklist
  localparam int DEPTHS[LANES] = '{8192, 2048, 4, 1024, 1};
  localparam int WIDTHS[LANES] = '{340, 340, 116, 388, 388};
  localparam bit LIVES[LANES] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};

  // rows that share a live-table row, and rows in other banks
  localparam int ROWS[LANES][SLOTS] = '{
      '{1, 2, 4160, 8191},
      '{0, 1, 64, 2047},
      '{0, 1, 2, 3},
      '{0, 255, 256, 1023},
      '{0, 0, 0, 0}
  };

  logic clk = 1'b0;
  logic running = 1'b1;
  int cycle = 0;
  int passed[LANES];
  int failed[LANES];

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [63:0] xorshift(logic [63:0] x);
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    return x;
  endfunction

  for (genvar n = 0; n < LANES; n++) begin : g_lane
    localparam int DEPTH = DEPTHS[n];
    localparam int WIDTH = WIDTHS[n];
    localparam bit LIVE_IN_FLOPS = LIVES[n];
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int LATENCY = LIVE_IN_FLOPS ? 1 : 2;

    logic rd_en = 1'b0;
    logic [AW-1:0] rd_addr = '0;
    logic [WIDTH-1:0] rd_data;
    logic wr_en = 1'b0;
    logic [AW-1:0] wr_addr = '0;
    logic [WIDTH-1:0] wr_data = '0;

    logic [63:0] rng = 64'h9e37_79b9_7f4a_7c15 + 64'(n);
    logic [WIDTH-1:0] model[int];
    logic pend_valid[2] = '{1'b0, 1'b0};
    logic [WIDTH-1:0] pend_old[2];
    logic [WIDTH-1:0] pend_new[2];
    int initialized = 0;
    int took_new = 0;

    shm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .LIVE_IN_FLOPS(LIVE_IN_FLOPS)
    ) u_dut (
        .i_clk    (clk),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data)
    );

    always @(posedge clk) begin
      logic [WORDS*32-1:0] data;

      // check the read due in this cycle
      if (pend_valid[LATENCY-1]) begin
        if (rd_data === pend_old[LATENCY-1]) begin
          passed[n]++;
        end else if (!LIVE_IN_FLOPS && rd_data === pend_new[LATENCY-1]) begin
          passed[n]++;
          took_new++;
        end else begin
          failed[n]++;
          $display("lane %0d cycle %0d: read returned %h, expected %h", n, cycle, rd_data,
                   pend_old[LATENCY-1]);
        end
      end

      // reference of the read and write sampled at this edge
      pend_valid[1] = pend_valid[0];
      pend_old[1]   = pend_old[0];
      pend_new[1]   = pend_new[0];
      pend_valid[0] = rd_en;
      if (rd_en) begin
        pend_old[0] = model[int'(rd_addr)];
        pend_new[0] = (wr_en && wr_addr == rd_addr) ? wr_data : pend_old[0];
      end
      if (wr_en) begin
        model[int'(wr_addr)] = wr_data;
      end

      // next stimulus, each slot written once before the first read
      for (int w = 0; w < WORDS; w++) begin
        rng = xorshift(rng);
        data[w*32+:32] = rng[63:32];
      end
      rng = xorshift(rng);
      wr_data <= data[WIDTH-1:0];
      if (!running) begin
        rd_en <= 1'b0;
        wr_en <= 1'b0;
      end else if (initialized < SLOTS) begin
        rd_en   <= 1'b0;
        wr_en   <= 1'b1;
        wr_addr <= AW'(ROWS[n][initialized]);
        initialized++;
      end else begin
        rd_en   <= rng[0] || rng[1];
        wr_en   <= rng[2] || rng[3];
        rd_addr <= AW'(ROWS[n][rng[5:4]]);
        wr_addr <= AW'(ROWS[n][rng[7:6]]);
      end
    end
  end

  initial begin
    int total_passed;
    int total_failed;

    repeat (CYCLES) @(posedge clk);
    running <= 1'b0;
    repeat (4) @(posedge clk);

    total_passed = 0;
    total_failed = 0;
    for (int n = 0; n < LANES; n++) begin
      total_passed += passed[n];
      total_failed += failed[n];
    end
    $display("reads that saw the same-cycle write: %0d %0d %0d", g_lane[0].took_new,
             g_lane[1].took_new, g_lane[2].took_new);
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "read data mismatches");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog expired");
  end

endmodule
