module tb_ram_1r1w;

  localparam int LANES = 7;
  localparam int SLOTS = 4;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 25000;
  localparam int WORDS = 23;
  localparam int VERSIONS = 3;
  localparam int LATENCY_MAX = 3;
  localparam int FLOP_BITS_MAX = 4096;

  // full sketch, layout sketch, formal sketch, full blacklist, formal blacklist, meter sketch row,
  // meter policer
  localparam int DEPTHS[LANES] = '{8192, 2048, 4, 1024, 1, 4096, 256};
  localparam int WIDTHS[LANES] = '{340, 340, 116, 388, 388, 39, 724};
  localparam bit LIVES[LANES] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1};

  // rows that share a live-table row, and rows in other banks
  localparam int ROWS[LANES][SLOTS] = '{
      '{1, 2, 4160, 8191},
      '{0, 1, 64, 2047},
      '{0, 1, 2, 3},
      '{0, 255, 256, 1023},
      '{0, 0, 0, 0},
      '{1, 2, 2113, 4095},
      '{0, 1, 128, 255}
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
    localparam int LATENCY = LIVE_IN_FLOPS ? 1 : 3;
    localparam bit MACROS = (DEPTH * WIDTH) > FLOP_BITS_MAX;

    logic rd_en = 1'b0;
    logic [AW-1:0] rd_addr = '0;
    logic rd_access = 1'b0;
    logic [WIDTH-1:0] rd_data;
    logic wr_en = 1'b0;
    logic [AW-1:0] wr_addr = '0;
    logic [WIDTH-1:0] wr_data = '0;

    logic [63:0] rng = 64'h9e37_79b9_7f4a_7c15 + 64'(n);
    logic [WIDTH-1:0] model[int];
    int initialized = 0;

    // reads in flight, youngest first, each with the versions it may return
    bit pend_valid[LATENCY_MAX] = '{default: 1'b0};
    bit pend_access[LATENCY_MAX];
    int pend_addr[LATENCY_MAX];
    int pend_count[LATENCY_MAX];
    logic [WIDTH-1:0] pend_version[LATENCY_MAX][VERSIONS];

    int choices[VERSIONS + 1];
    int returned[VERSIONS];
    int skipped = 0;
    int idle_reads = 0;

    shm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .LIVE_IN_FLOPS(LIVE_IN_FLOPS)
    ) u_dut (
        .i_clk      (clk),
        .i_rd_en    (rd_en),
        .i_rd_addr  (rd_addr),
        .i_rd_access(rd_access),
        .o_rd_data  (rd_data),
        .i_wr_en    (wr_en),
        .i_wr_addr  (wr_addr),
        .i_wr_data  (wr_data)
    );

    // no copy is read in a cycle without an access
    if (!LIVE_IN_FLOPS && MACROS) begin : g_idle_probe
      always @(posedge clk) begin
        if (!rd_access && (u_dut.g_banks.copy_rd != '0)) idle_reads++;
      end
    end

    always @(posedge clk) begin
      logic [WORDS*32-1:0] data;
      bit match;

      // check the read due in this cycle
      if (pend_valid[LATENCY-1] && pend_access[LATENCY-1]) begin
        choices[pend_count[LATENCY-1]]++;
        match = 0;
        for (int v = 0; v < pend_count[LATENCY-1]; v++) begin
          if (!match && (rd_data === pend_version[LATENCY-1][v])) begin
            match = 1;
            returned[v]++;
          end
        end
        if (match) begin
          passed[n]++;
        end else begin
          failed[n]++;
          $display("lane %0d cycle %0d: read of row %0d returned %h, expected one of %0d versions",
                   n, cycle, pend_addr[LATENCY-1], rd_data, pend_count[LATENCY-1]);
        end
      end else if (pend_valid[LATENCY-1]) begin
        skipped++;
      end

      // a write one cycle after the lookup is a third allowed version
      if (!LIVE_IN_FLOPS && pend_valid[0] && wr_en && (int'(wr_addr) == pend_addr[0])) begin
        pend_version[0][pend_count[0]] = wr_data;
        pend_count[0]++;
      end

      for (int k = LATENCY - 1; k > 0; k--) begin
        pend_valid[k]   = pend_valid[k-1];
        pend_access[k]  = pend_access[k-1];
        pend_addr[k]    = pend_addr[k-1];
        pend_count[k]   = pend_count[k-1];
        pend_version[k] = pend_version[k-1];
      end

      // reference of the read and write sampled at this edge
      rng = xorshift(rng);
      pend_valid[0] = rd_en;
      pend_access[0] = rng[2:0] != 3'd0;
      if (rd_en) begin
        pend_addr[0] = int'(rd_addr);
        pend_version[0][0] = model[int'(rd_addr)];
        pend_count[0] = 1;
        if (!LIVE_IN_FLOPS && wr_en && (wr_addr == rd_addr)) begin
          pend_version[0][1] = wr_data;
          pend_count[0] = 2;
        end
      end
      if (wr_en) begin
        model[int'(wr_addr)] = wr_data;
      end

      // the access of a read falls two cycles after its lookup
      if (LIVE_IN_FLOPS) rd_access <= rng[3];
      else rd_access <= pend_valid[1] && pend_access[1];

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

  // coverage goals of the live-table lanes
  function automatic void check_lane(int n, int choices[VERSIONS+1], int returned[VERSIONS],
                                     int skipped, int idle_reads);
    $display(
        "lane %0d: reads with 1, 2 and 3 allowed versions %0d %0d %0d, returned versions %0d %0d %0d, skipped %0d",
        n, choices[1], choices[2], choices[3], returned[0], returned[1], returned[2], skipped);
    if (choices[3] == 0) begin
      failed[n]++;
      $display("lane %0d: no read met writes in both the lookup cycle and the next", n);
    end
    if (skipped == 0) begin
      failed[n]++;
      $display("lane %0d: no read skipped its access", n);
    end
    if (idle_reads != 0) begin
      failed[n]++;
      $display("lane %0d: %0d copy reads without an access", n, idle_reads);
    end
  endfunction

  initial begin
    int total_passed;
    int total_failed;

    repeat (CYCLES) @(posedge clk);
    running <= 1'b0;
    repeat (6) @(posedge clk);

    check_lane(0, g_lane[0].choices, g_lane[0].returned, g_lane[0].skipped, g_lane[0].idle_reads);
    check_lane(1, g_lane[1].choices, g_lane[1].returned, g_lane[1].skipped, g_lane[1].idle_reads);
    check_lane(2, g_lane[2].choices, g_lane[2].returned, g_lane[2].skipped, g_lane[2].idle_reads);
    check_lane(5, g_lane[5].choices, g_lane[5].returned, g_lane[5].skipped, g_lane[5].idle_reads);

    total_passed = 0;
    total_failed = 0;
    for (int n = 0; n < LANES; n++) begin
      total_passed += passed[n];
      total_failed += failed[n];
    end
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
