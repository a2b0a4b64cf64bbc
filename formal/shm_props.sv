module shm_props
  import shm_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  // ports
  input logic                 i_hdr_accept,
  input logic                 i_verdict_valid,
  input logic                 i_verdict_ready,
  input logic [SEQ_W-1:0]     i_verdict_seq,
  // table writes at s9
  input logic                 i_sk_wr_en,
  input logic [SK_SET_W-1:0]  i_sk_wr_set,
  input logic [SK_ROW_W-1:0]  i_sk_wr_row,
  input logic                 i_bl_wr_en,
  input logic [BL_SET_W-1:0]  i_bl_wr_set,
  input logic [BL_ROW_W-1:0]  i_bl_wr_row,
  // s8 and s10
  /* verilator lint_off UNUSEDSIGNAL */  // only some item fields are checked
  input item_t                i_s8,
  input item_t                i_s10,
  /* verilator lint_on UNUSEDSIGNAL */
  input sk_row_t              i_s8_sk_row,
  input sk_counts_t           i_s8_sk_counts,
  input logic                 i_s8_bl_reads,
  input bl_row_t              i_s8_bl_row,
  input logic                 i_s8_hdr,
  input logic                 i_s8_listed,
  input logic                 i_s8_can_insert,
  input sw_cmd_t              i_sw_cmd,
  input sk_outcome_e          i_s8_outcome,
  input logic                 i_s8_insert_req,
  input logic                 i_s8_retry,
  input logic                 i_s8_wr_en,
  input logic [SK_SET_W-1:0]  i_s8_wr_set,
  input sk_set_t              i_s8_wr_row,
  input logic [CNT_W-1:0]     i_s8_threshold,
  input action_e              i_s10_action,
  input reason_e              i_s10_reason,
  // time base and configuration
  input logic [MS_BITS-1:0]   i_ms,
  input logic [11:0]          i_scan_interval,
  input logic                 i_sw_take,
  input logic                 i_scan_short,
  input logic                 i_bank,
  input logic [1:0]           i_bank_inflight,
  input action_e              i_action,
  input logic [7:0]           i_threshold
);

  sk_row_t sk_row;
  bl_row_t bl_row;
  logic s8_live;
  logic s10_live;
  sk_outcome_e sk_outcome;
  logic sk_insert_req;
  logic sk_retry;
  logic sk_decision_ok;
  logic sk_write_ok;
  logic [SEQ_W-1:0] sent_seq;
  logic [7:0] owed;
  logic release_late;
  logic release_lag;
  logic bank_flip_busy;
  action_e s10_action;
  logic [CNT_W-1:0] s8_threshold;
  logic s8_sk_reads;
  logic s10_hdr;

  assign s8_sk_reads = i_s8.valid && i_s8.sk_read;
  assign s10_hdr = i_s10.valid && (i_s10.ctx.kind == ITEM_HDR);

  shm_shadow u_shadow (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_hdr_accept    (i_hdr_accept),
    .i_verdict_valid (i_verdict_valid),
    .i_verdict_ready (i_verdict_ready),
    .i_sk_wr_en      (i_sk_wr_en),
    .i_sk_wr_set     (i_sk_wr_set),
    .i_sk_wr_row     (sk_set_t'(i_sk_wr_row)),
    .i_bl_wr_en      (i_bl_wr_en),
    .i_bl_wr_set     (i_bl_wr_set),
    .i_bl_wr_row     (bl_row_t'(i_bl_wr_row)),
    .i_s8_hdr        (i_s8_hdr),
    .i_s8_sk_set     (i_s8.hash.sk_set),
    .i_s8_bl_set     (i_s8.hash.bl_set),
    .i_s8_key        (i_s8.key),
    .i_s8_other_set  (i_s8.hash.bl_other_set),
    .i_s8_other_key  (i_s8.other_key),
    .i_s8_ms         (i_s8.ctx.ms),
    .i_s8            (i_s8),
    .i_sw_cmd        (i_sw_cmd),
    .i_s8_listed     (i_s8_listed),
    .i_s8_can_insert (i_s8_can_insert),
    .i_s8_threshold  (i_s8_threshold),
    .i_s8_counts     (i_s8_sk_counts),
    .i_s8_wr_en      (i_s8_wr_en),
    .i_s8_wr_set     (i_s8_wr_set),
    .i_s8_wr_row     (i_s8_wr_row),
    .i_ms            (i_ms),
    .i_scan_interval (i_scan_interval),
    .i_sw_take       (i_sw_take),
    .i_scan_short    (i_scan_short),
    .i_bank          (i_bank),
    .i_bank_inflight (i_bank_inflight),
    .i_action        (i_action),
    .i_threshold     (i_threshold),
    .o_sk_row        (sk_row),
    .o_bl_row        (bl_row),
    .o_s8_live       (s8_live),
    .o_s10_live      (s10_live),
    .o_sk_outcome    (sk_outcome),
    .o_sk_insert_req (sk_insert_req),
    .o_sk_retry      (sk_retry),
    .o_sk_decision_ok(sk_decision_ok),
    .o_sk_write_ok   (sk_write_ok),
    .o_sent_seq      (sent_seq),
    .o_owed          (owed),
    .o_release_late  (release_late),
    .o_release_lag   (release_lag),
    .o_bank_flip_busy(bank_flip_busy),
    .o_s10_action    (s10_action),
    .o_s8_threshold  (s8_threshold)
  );

  function automatic logic counts_match(sk_row_t row, sk_counts_t counts);
    logic match;
    match = 1'b1;
    for (int w = 0; w < SK_WAYS; w++) begin
      match &= counts[w] == CNT_W'($countones(row[w].bitmap));
    end
    return match;
  endfunction

  function automatic logic keys_unique(bl_row_t row);
    logic unique_keys;
    unique_keys = 1'b1;
    for (int a = 0; a < BL_WAYS; a++) begin
      for (int b = a + 1; b < BL_WAYS; b++) begin
        unique_keys &= !(row[a].valid && row[b].valid && (row[a].key == row[b].key));
      end
    end
    return unique_keys;
  endfunction

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // forwarded state
  p_sketch_row :
  assert property (s8_sk_reads |-> i_s8_sk_row == sk_row);
  p_sketch_counts :
  assert property (s8_sk_reads |-> counts_match(i_s8_sk_row, i_s8_sk_counts));
  p_blacklist_row :
  assert property (i_s8_bl_reads |-> i_s8_bl_row == bl_row);

  // sketch rule
  p_sketch_outcome :
  assert property (i_s8_outcome == sk_outcome && i_s8_insert_req == sk_insert_req &&
                   i_s8_retry == sk_retry);
  p_sketch_decision :
  assert property (sk_decision_ok);
  p_sketch_write :
  assert property (sk_write_ok);

  // verdict order
  p_verdict_seq :
  assert property (i_verdict_valid |-> i_verdict_seq == sent_seq);
  p_verdict_header :
  assert property (i_verdict_valid |-> owed != '0);

  // blacklist keys
  p_keys_unique :
  assert property (i_bl_wr_en |-> keys_unique(bl_row_t'(i_bl_wr_row)));

  // expiry and release
  p_skip_listed :
  assert property (i_s8_hdr && !i_s8.sk_read |-> i_s8_listed);
  p_listed_live :
  assert property (i_s8_listed |-> s8_live);
  p_live_listed :
  assert property (s8_live |-> i_s8_listed);
  p_verdict_listed :
  assert property (s10_hdr && (i_s10_reason == RSN_LISTED) |-> s10_live);
  p_release_bound :
  assert property (!release_late);
  p_release_lag :
  assert property (!release_lag);

  // commit
  p_flip_idle :
  assert property (!bank_flip_busy);
  p_action_bank :
  assert property (s10_hdr && (i_s10_action != ACT_PASS) |-> i_s10_action == s10_action);
  p_threshold_bank :
  assert property (i_s8.valid |-> i_s8_threshold == s8_threshold);

endmodule

bind shm_top shm_props u_props (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_hdr_accept   (hdr_accept),
  .i_verdict_valid(o_m_axis_verdict_tvalid),
  .i_verdict_ready(i_m_axis_verdict_tready),
  .i_verdict_seq  (o_m_axis_verdict_tdata[VERDICT_W-1-:SEQ_W]),
  .i_sk_wr_en     (u_sketch.u_ram.i_wr_en),
  .i_sk_wr_set    (u_sketch.u_ram.i_wr_addr),
  .i_sk_wr_row    (u_sketch.u_ram.i_wr_data),
  .i_bl_wr_en     (u_bl.u_ram.i_wr_en),
  .i_bl_wr_set    (u_bl.u_ram.i_wr_addr),
  .i_bl_wr_row    (u_bl.u_ram.i_wr_data),
  .i_s8           (stage[8]),
  .i_s10          (stage[10]),
  .i_s8_sk_row    (u_sketch.row),
  .i_s8_sk_counts (u_sketch.counts),
  .i_s8_bl_reads  (u_bl.s8_hdr || u_bl.s8_scan || u_bl.s8_sw_insert || u_bl.s8_sw_delete ||
                   u_bl.s8_sw_read),
  .i_s8_bl_row    (u_bl.s8_row),
  .i_s8_hdr       (u_bl.s8_hdr),
  .i_s8_listed    (s8_listed),
  .i_s8_can_insert(s8_can_insert),
  .i_sw_cmd       (sw_cmd),
  .i_s8_outcome   (s8_outcome),
  .i_s8_insert_req(s8_insert_req),
  .i_s8_retry     (s8_retry),
  .i_s8_wr_en     (u_sketch.wr_en_nxt),
  .i_s8_wr_set    (u_sketch.wr_nxt.set),
  .i_s8_wr_row    ({u_sketch.wr_nxt.claim, u_sketch.wr_nxt.row}),
  .i_s8_threshold (s8_threshold),
  .i_s10_action   (verdict_s10.action),
  .i_s10_reason   (verdict_s10.reason),
  .i_ms           (ms_now),
  .i_scan_interval(bank_cfg[active_bank].scan_interval),
  .i_sw_take      (sw_take),
  .i_scan_short   (inject && (age_ctx.kind == ITEM_SCAN) && !age_ctx.scan_bl),
  .i_bank         (active_bank),
  .i_bank_inflight(bank_inflight),
  .i_action       (bank_cfg[active_bank].action),
  .i_threshold    (bank_cfg[active_bank].threshold)
);
