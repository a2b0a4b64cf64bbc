module shm_syn_flow_table
  import shm_syn_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind and the maintenance position are used
    input  item_ctx_t                 i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_lookup,
    input  logic      [    SUB_W-1:0] i_index,
    input  logic      [    SET_W-1:0] i_hash_set,
    input  logic                      i_s18_valid,
    input  logic                      i_s19_valid,
    input  logic                      i_s20_valid,
    input  logic                      i_s19_reads_any,
    input  logic      [  MS_BITS-1:0] i_s19_ms,
    input  logic      [     FP_W-1:0] i_s19_fp,
    input  logic      [     FP_W-1:0] i_s20_fp,
    input  logic      [TIMEOUT_W-1:0] i_idle_ms,
    input  logic      [TIMEOUT_W-1:0] i_close_ms,
    output logic                      o_rd_en,
    output logic      [    SET_W-1:0] o_rd_set,
    input  flow_row_t                 i_rd_row,
    output logic                      o_wr_en,
    output logic      [    SET_W-1:0] o_wr_set,
    output flow_row_t                 o_wr_row,
    output logic                      o_s19_reads,
    output logic      [         31:0] o_s19_value,
    output logic                      o_s20_reads,
    output logic      [    SET_W-1:0] o_s20_set,
    output flow_row_t                 o_s20_row,
    output logic      [     WAYS-1:0] o_s20_match,
    output logic      [     WAYS-1:0] o_s20_live,
    output logic      [     WAYS-1:0] o_s20_refresh,
    output logic                      o_s20_forward,
    output logic                      o_s20_fp_equal,
    output logic      [     WAYS-1:0] o_s21_own,
    output logic      [     WAYS-1:0] o_s21_fresh,
    input  logic                      i_write,
    input  flow_row_t                 i_row,
    input  logic      [     WAYS-1:0] i_own,
    input  logic      [     WAYS-1:0] i_fresh
);

  typedef logic [SET_W-1:0] set_t;

  function automatic flow_row_t forward(flow_row_t row, set_t set, logic wr_en, set_t wr_set,
                                        flow_row_t wr_row);
    return (wr_en && (wr_set == set)) ? wr_row : row;
  endfunction

  // s17 item
  logic s17_scan;
  logic s17_init;
  logic s17_lookup;
  logic [SUB_W-1:0] s17_scan_subtable;
  set_t s17_maint_set;
  logic s17_reads;
  set_t s17_set;

  assign s17_scan = i_valid && (i_ctx.kind == ITEM_SCAN);
  assign s17_init = i_valid && (i_ctx.kind == ITEM_INIT);
  assign s17_lookup = i_valid && i_lookup && ((i_ctx.kind == ITEM_HDR) || (i_ctx.kind == ITEM_SW));
  assign s17_scan_subtable = i_ctx.maint_pos[SCAN_POS_W-1-:SUB_W];

  if (SET_BITS > 0) begin : g_maint_set
    assign s17_maint_set = i_ctx.maint_pos[SET_BITS-1:0];
  end else begin : g_one_set
    assign s17_maint_set = '0;
  end

  assign s17_reads = s17_lookup || (s17_scan && (s17_scan_subtable == i_index));
  assign s17_set   = (s17_scan || s17_init) ? s17_maint_set : i_hash_set;

  // stage registers
  logic s18_reads_r;
  logic s19_reads_r;
  logic s20_reads_r;
  set_t s18_set_r;
  set_t s19_set_r;
  set_t s20_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s18_reads_r <= 1'b0;
      s19_reads_r <= 1'b0;
      s20_reads_r <= 1'b0;
    end else begin
      s18_reads_r <= s17_reads;
      s19_reads_r <= s18_reads_r;
      s20_reads_r <= s19_reads_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s18_set_r <= s17_set;
    end
    if (i_s18_valid) begin
      s19_set_r <= s18_set_r;
    end
    if (i_s19_valid) begin
      s20_set_r <= s19_set_r;
    end
  end

  // write registers of s21 and s22
  logic s21_wr_r;
  set_t s21_set_r;
  flow_row_t s21_row_r;
  logic [WAYS-1:0] s21_own_r;
  logic [WAYS-1:0] s21_fresh_r;
  logic s22_wr_r;
  set_t s22_set_r;
  flow_row_t s22_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s21_wr_r <= 1'b0;
      s22_wr_r <= 1'b0;
    end else begin
      s21_wr_r <= i_s20_valid && i_write;
      s22_wr_r <= s21_wr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s20_valid && i_write) begin
      s21_set_r   <= s20_set_r;
      s21_row_r   <= i_row;
      s21_own_r   <= i_own;
      s21_fresh_r <= i_fresh;
    end
    if (s21_wr_r) begin
      s22_set_r <= s21_set_r;
      s22_row_r <= s21_row_r;
    end
  end

  // ram ports
  // the stage flops hold power-up values until the first reset edge, so reset gates both enables
  assign o_rd_en  = i_rst_n && s17_reads;
  assign o_rd_set = s17_set;
  assign o_wr_en  = i_rst_n && s21_wr_r;
  assign o_wr_set = s21_set_r;
  assign o_wr_row = s21_row_r;

  // forwarding distances
  // a read issued at s17 in cycle c sees the writes issued up to c-1, so it lacks the four items
  // ahead. at s18 the items four and three ahead sit in the s22 and s21 write registers, at s19
  // the item two ahead is in s21, and at s20 the item one ahead is in s21.
  flow_row_t s18_row;
  flow_row_t s19_row_r;

  assign s18_row = forward(
      forward(
          i_rd_row, s18_set_r, s22_wr_r, s22_set_r, s22_row_r
      ),
      s18_set_r,
      s21_wr_r,
      s21_set_r,
      s21_row_r
  );

  always_ff @(posedge i_clk) begin
    if (s18_reads_r) begin
      s19_row_r <= s18_row;
    end
  end

  // s19 figures per way
  flow_row_t s19_row;
  logic [TIMEOUT_W-1:0] idle_limit;
  logic [TIMEOUT_W-1:0] close_limit;
  logic [WAYS-1:0] s19_match;
  logic [WAYS-1:0] s19_live;
  logic [WAYS-1:0] s19_refresh;
  logic [31:0] s19_value;

  assign idle_limit = refresh_limit(i_idle_ms);
  assign close_limit = refresh_limit(i_close_ms);
  assign s19_row = forward(s19_row_r, s19_set_r, s21_wr_r, s21_set_r, s21_row_r);

  always_comb begin
    s19_value = '0;
    for (int w = 0; w < WAYS; w++) begin
      logic [MS_BITS-1:0] remaining;
      remaining = s19_row[w].expiry - i_s19_ms;
      s19_match[w] = s19_reads_r && s19_row[w].valid && (s19_row[w].fp == i_s19_fp);
      s19_live[w] = s19_row[w].valid && expiry_live(s19_row[w].expiry, i_s19_ms);
      case (s19_row[w].phase)
        PHASE_OPEN: s19_refresh[w] = remaining_below(remaining, idle_limit);
        PHASE_CLOSING: s19_refresh[w] = remaining_below(remaining, close_limit);
        default: s19_refresh[w] = 1'b0;
      endcase

      // no flow is held in two ways, so at most one valid way of the four sets matches
      if (s19_match[w]) begin
        s19_value |= s19_row[w].value;
      end
    end
  end

  assign o_s19_reads = s19_reads_r;
  assign o_s19_value = s19_value;

  // s20 registers
  flow_row_t s20_row_r;
  logic [WAYS-1:0] s20_match_r;
  logic [WAYS-1:0] s20_live_r;
  logic [WAYS-1:0] s20_refresh_r;
  logic s20_same_set_r;
  logic s20_fp_equal_r;

  always_ff @(posedge i_clk) begin
    if (s19_reads_r) begin
      s20_row_r <= s19_row;
      s20_match_r <= s19_match;
      s20_live_r <= s19_live;
      s20_refresh_r <= s19_refresh;
    end
    if (i_s19_reads_any) begin
      s20_same_set_r <= s19_set_r == s20_set_r;
      s20_fp_equal_r <= i_s19_fp == i_s20_fp;
    end
  end

  assign o_s20_reads = s20_reads_r;
  assign o_s20_set = s20_set_r;
  assign o_s20_row = s20_row_r;
  assign o_s20_match = s20_match_r;
  assign o_s20_live = s20_live_r;
  assign o_s20_refresh = s20_refresh_r;
  assign o_s20_forward = s21_wr_r && s20_same_set_r && s20_reads_r;
  assign o_s20_fp_equal = s20_fp_equal_r;
  assign o_s21_own = s21_own_r;
  assign o_s21_fresh = s21_fresh_r;

`ifndef SYNTHESIS
  function automatic logic fps_unique(flow_row_t row);
    logic unique_fps;
    unique_fps = 1'b1;
    for (int a = 0; a < WAYS; a++) begin
      for (int b = a + 1; b < WAYS; b++) begin
        if (row[a].valid && row[b].valid && (row[a].fp == row[b].fp)) begin
          unique_fps = 1'b0;
        end
      end
    end
    return unique_fps;
  endfunction

  function automatic logic states_legal(flow_row_t row);
    logic legal;
    legal = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (row[w].valid && ((row[w].phase == PHASE_OPENING) && row[w].learned)) begin
        legal = 1'b0;
      end
      if (row[w].valid && !((row[w].phase == PHASE_OPENING) || (row[w].phase == PHASE_OPEN) ||
                            (row[w].phase == PHASE_CLOSING))) begin
        legal = 1'b0;
      end
      if (row[w].valid && (row[w].phase == PHASE_OPEN) && row[w].fin_in && row[w].fin_out) begin
        legal = 1'b0;
      end
      if (row[w].valid && (row[w].phase == PHASE_OPENING) && (row[w].fin_in || row[w].fin_out)) begin
        legal = 1'b0;
      end
    end
    return legal;
  endfunction

  // ram enables
  a_read_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> (s17_lookup || s17_scan));
  a_init_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s17_init |-> !o_rd_en);

  // rows written
  a_row_fps_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s21_wr_r |-> fps_unique(s21_row_r));
  a_row_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s21_wr_r |-> states_legal(s21_row_r));

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {s18_reads_r, s19_reads_r, s20_reads_r, s21_wr_r, s22_wr_r}
  ));
`endif

endmodule
