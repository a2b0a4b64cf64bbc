module shm_evt #(
    parameter  int WIDTH   = 128,
    parameter  int DEPTH   = 64,
    parameter  int LANES   = 4,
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
  logic [BANKS-1:0] bank_select_r;
  logic [ROWS-1:0] row_select_r;
  logic [BANKS-1:0][WIDTH-1:0] bank_head;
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

  // interleaved banks
  // entry n sits in bank n modulo BANKS, so the records of one cycle land in different banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [WIDTH-1:0] mem[ROWS];
    logic [BANK_W-1:0] lane;
    logic row_carry;
    logic [ROW_W-1:0] row;
    logic write;

    assign lane = BANK_W'(b) - wr_ptr_r[BANK_W-1:0];
    assign row_carry = lane > ~wr_ptr_r[BANK_W-1:0];
    assign row = wr_ptr_r[PTR_W-1:BANK_W] + ROW_W'(row_carry);
    assign write = TAKE_W'(lane) < taken;

    always_ff @(posedge i_clk) begin
      if (write) begin
        mem[row] <= i_rec[lane];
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
  a_selects_match_pointer :
  assert property ((bank_select_r == BANKS'(1) << rd_ptr_r[BANK_W-1:0]) &&
                   (row_select_r == ROWS'(1) << rd_ptr_r[PTR_W-1:BANK_W]));
  a_tvalid_held :
  assert property (o_m_axis_event_tvalid && !i_m_axis_event_tready |=> o_m_axis_event_tvalid);
  a_tdata_stable :
  assert property (o_m_axis_event_tvalid && !i_m_axis_event_tready |=> $stable(head));
`endif

endmodule
