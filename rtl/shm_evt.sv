module shm_evt #(
    parameter  int WIDTH   = 128,
    parameter  int DEPTH   = 64,
    parameter  int LANES   = 4,
    parameter  bit USE_RAM = 1'b0,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int LOST_W  = $clog2(LANES + 1)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [  LANES-1:0][WIDTH-1:0] i_rec,
    input  logic [  LANES-1:0]            i_rec_valid,
    output logic                          o_m_axis_event_tvalid,
    input  logic                          i_m_axis_event_tready,
    output logic [  WIDTH-1:0]            o_m_axis_event_tdata,
    output logic [COUNT_W-1:0]            o_count,
    output logic [ LOST_W-1:0]            o_lost
);

  localparam int BANKS = LANES;
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROWS = DEPTH / BANKS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int PTR_W = $clog2(DEPTH);
  localparam int TAKE_W = $clog2(LANES + 1);
  localparam logic [COUNT_W-1:0] DEPTH_COUNT = COUNT_W'(DEPTH);

  // geometry checks
  if (LANES < 2 || BANKS != 2 ** BANK_W) begin : g_lanes_check
    $error("shm_evt: LANES must be a power of two of at least 2");
  end
  if (DEPTH != 2 ** PTR_W || DEPTH < 2 * LANES) begin : g_depth_check
    $error("shm_evt: DEPTH must be a power of two of at least 2 * LANES");
  end

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] free_count;
  logic [TAKE_W-1:0] offered;
  logic [TAKE_W-1:0] taken;
  logic pop;
  logic [WIDTH-1:0] head;

  // records that fit
  always_comb begin
    offered = '0;
    for (int k = 0; k < LANES; k++) begin
      offered = offered + TAKE_W'(i_rec_valid[k]);
    end

    free_count = DEPTH_COUNT - count_r;
    if (COUNT_W'(offered) <= free_count) begin
      taken = offered;
    end else begin
      taken = TAKE_W'(free_count);
    end
  end

  // pointers and fill
  always_comb begin
    pop = o_m_axis_event_tvalid && i_m_axis_event_tready;
    wr_ptr_nxt = wr_ptr_r + PTR_W'(taken);
    rd_ptr_nxt = rd_ptr_r + PTR_W'(pop);
    count_nxt = count_r + COUNT_W'(taken) - COUNT_W'(pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // interleaved banks
  // entry n sits in bank n modulo BANKS, so the records of one cycle land in different banks
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0][ROW_W-1:0] bank_row;
  logic [BANKS-1:0][WIDTH-1:0] bank_data;

  for (genvar b = 0; b < BANKS; b++) begin : g_lane
    logic [BANK_W-1:0] lane;
    logic row_carry;

    assign lane = BANK_W'(b) - wr_ptr_r[BANK_W-1:0];
    assign row_carry = lane > ~wr_ptr_r[BANK_W-1:0];
    assign bank_row[b] = wr_ptr_r[PTR_W-1:BANK_W] + ROW_W'(row_carry);
    assign bank_write[b] = TAKE_W'(lane) < taken;
    assign bank_data[b] = i_rec[lane];
  end

  if (!USE_RAM) begin : g_flops
    logic [BANKS-1:0] bank_select_r;
    logic [ROWS-1:0] row_select_r;
    logic [BANKS-1:0][WIDTH-1:0] bank_head;

    // one-hot copies of the read pointer
    // The head is an and-or of the entries under these selects, which maps to about a third
    // of the cells of a multiplexer tree on the binary pointer (the library has no mux cell).
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_select_r <= BANKS'(1);
        row_select_r  <= ROWS'(1);
      end else if (pop) begin
        bank_select_r <= {bank_select_r[BANKS-2:0], bank_select_r[BANKS-1]};
        if (bank_select_r[BANKS-1]) begin
          row_select_r <= {row_select_r[ROWS-2:0], row_select_r[ROWS-1]};
        end
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic [WIDTH-1:0] mem[ROWS];

      always_ff @(posedge i_clk) begin
        if (bank_write[b]) begin
          mem[bank_row[b]] <= bank_data[b];
        end
      end

      always_comb begin
        bank_head[b] = '0;
        for (int r = 0; r < ROWS; r++) begin
          bank_head[b] |= {WIDTH{row_select_r[r]}} & mem[r];
        end
      end
    end

    // head
    always_comb begin
      head = '0;
      for (int b = 0; b < BANKS; b++) begin
        head |= {WIDTH{bank_select_r[b]}} & bank_head[b];
      end
    end

`ifndef SYNTHESIS
    a_selects_match_pointer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (bank_select_r == BANKS'(1) << rd_ptr_r[BANK_W-1:0]) &&
      (row_select_r == ROWS'(1) << rd_ptr_r[PTR_W-1:BANK_W]));
`endif

  end else begin : g_ram
    logic [COUNT_W-1:0] old_left;
    logic head_load;
    logic head_from_ram;
    logic head_from_write;
    logic [BANK_W-1:0] next_bank;
    logic [BANKS-1:0] bank_read;
    logic [BANKS-1:0][WIDTH-1:0] bank_rd_data;
    logic bypass_r;
    logic [BANK_W-1:0] head_bank_r;
    logic [WIDTH-1:0] bypass_data_r;

    // The wrapper returns a read one cycle late, so the next head is read while the current one
    // leaves. A record written into an empty FIFO is taken from the write lanes instead, because
    // the read in its cycle would see the old row. Reset gates the enables, because the pointers
    // hold power-up values until the first reset edge.
    always_comb begin
      old_left = count_r - COUNT_W'(pop);
      head_load = pop || (count_r == '0);
      head_from_ram = head_load && (old_left != '0);
      head_from_write = head_load && (old_left == '0) && (taken != '0);
      next_bank = rd_ptr_nxt[BANK_W-1:0];
      for (int b = 0; b < BANKS; b++) begin
        bank_read[b] = i_rst_n && head_from_ram && (next_bank == BANK_W'(b));
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      shm_rf_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(WIDTH)
      ) u_rows (
          .i_clk    (i_clk),
          .i_rd_en  (bank_read[b]),
          .i_rd_addr(rd_ptr_nxt[PTR_W-1:BANK_W]),
          .o_rd_data(bank_rd_data[b]),
          .i_wr_en  (i_rst_n && bank_write[b]),
          .i_wr_addr(bank_row[b]),
          .i_wr_data(bank_data[b]),
          .i_wr_mask('1)
      );
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bypass_r <= 1'b0;
        head_bank_r <= '0;
      end else if (head_from_ram || head_from_write) begin
        bypass_r <= head_from_write;
        head_bank_r <= next_bank;
      end
    end

    always_ff @(posedge i_clk) begin
      if (head_from_write) begin
        bypass_data_r <= i_rec[0];
      end
    end

    assign head = bypass_r ? bypass_data_r : bank_rd_data[head_bank_r];

`ifndef SYNTHESIS
    a_head_bank_matches_pointer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r != '0) && !bypass_r |-> head_bank_r == rd_ptr_r[BANK_W-1:0]);
`endif
  end

  // valid drops in the first reset cycle, before the count clears
  assign o_m_axis_event_tvalid = i_rst_n && (count_r != '0);
  assign o_m_axis_event_tdata = head;
  assign o_count = count_r;
  assign o_lost = LOST_W'(offered - taken);

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // control inputs known
  a_controls_known :
  assert property (!$isunknown({i_rec_valid, i_m_axis_event_tready}));
  a_valid_packed :
  assert property ((i_rec_valid & (i_rec_valid + LANES'(1))) == '0);
  a_count_range :
  assert property (count_r <= DEPTH_COUNT);
  a_pointers_match_count :
  assert property ((wr_ptr_r - rd_ptr_r) == count_r[PTR_W-1:0]);
  a_loss_only_when_full :
  assert property ((o_lost != '0) |-> (COUNT_W'(taken) == free_count));
  a_tvalid_held :
  assert property (o_m_axis_event_tvalid && !i_m_axis_event_tready |=> o_m_axis_event_tvalid);
  a_tdata_stable :
  assert property (o_m_axis_event_tvalid && !i_m_axis_event_tready |=> $stable(head));
`endif

endmodule
