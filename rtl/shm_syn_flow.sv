module shm_syn_flow
  import shm_syn_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  item_ctx_t                      i_ctx,
    input  logic                           i_lookup,
    input  logic       [       HASH_W-1:0] i_flow_hash,
    input  item_info_t                     i_info,
    input  logic       [       HASH_W-1:0] i_mac,
    input  logic       [    TIMEOUT_W-1:0] i_handshake_ms,
    input  logic       [    TIMEOUT_W-1:0] i_idle_ms,
    input  logic       [    TIMEOUT_W-1:0] i_close_ms,
    output logic                           o_valid,
    output decision_t                      o_decision,
    output logic       [RECS_PER_ITEM-1:0] o_rec_valid,
    output record_t    [RECS_PER_ITEM-1:0] o_rec,
    output logic       [RECS_PER_ITEM-1:0] o_rec_tuple,
    output logic                           o_sw_done,
    output sw_resp_t                       o_sw_resp,
    output logic                           o_refused,
    output logic                           o_occupancy_inc,
    output logic       [          WAY_W:0] o_occupancy_dec
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [FP_W-1:0] fp_t;
  typedef logic [SUBTABLES-1:0][WAYS-1:0] cell_mask_t;

  function automatic set_t hash_set(logic [HASH_W-1:0] hash, int t);
    if (SET_BITS == 0) begin
      return '0;
    end
    return SET_W'(hash >> (SET_BITS * t));
  endfunction

  // the fingerprint of sub-table t is the hash with that sub-table's index bits taken out
  function automatic fp_t hash_fp(logic [HASH_W-1:0] hash, int t);
    logic [HASH_W-1:0] low;
    logic [HASH_W-1:0] high;
    low  = hash & ((HASH_W'(1) << (SET_BITS * t)) - HASH_W'(1));
    high = (hash >> (SET_BITS * (t + 1))) << (SET_BITS * t);
    return FP_W'(low | high);
  endfunction

  // s17 item
  logic [SUBTABLES-1:0][SET_W-1:0] s17_hash_set;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      s17_hash_set[t] = hash_set(i_flow_hash, t);
    end
  end

  // item stages
  logic s18_valid_r;
  logic s19_valid_r;
  logic s20_valid_r;
  logic s19_reads_any;
  logic [MS_BITS-1:0] s19_ms;
  item_ctx_t s20_ctx_r;
  logic [HASH_W-1:0] s19_hash_r;
  logic [HASH_W-1:0] s20_hash_r;
  item_info_t s20_info_r;
  logic s20_cookie_ok;
  logic [31:0] s20_syn_cookie_r;
  logic [MS_BITS-1:0] s20_expiry_handshake_r;
  logic [MS_BITS-1:0] s20_expiry_idle_r;
  logic [MS_BITS-1:0] s20_expiry_close_r;
  logic [31:0] s20_offset_r;
  logic [31:0] s20_reset_value_r;
  logic s20_cookie_same_r;
  logic s20_fwd_live_handshake_r;
  logic s20_fwd_live_idle_r;
  logic s20_fwd_live_close_r;
  logic s20_fwd_refresh_idle_r;
  logic s20_fwd_refresh_close_r;
  logic [31:0] s20_fwd_offset_r;
  logic [31:0] s20_fwd_reset_value_r;
  logic s20_fwd_cookie_same_r;
  logic s20_overflow_seen;
  logic s21_valid_r;
  decision_t s21_decision_r;

  // commit results
  decision_t decision_nxt;
  logic [SUBTABLES-1:0] write_nxt;
  flow_row_t [SUBTABLES-1:0] row_nxt;
  cell_mask_t own_nxt;
  cell_mask_t fresh_nxt;
  record_t [RECS_PER_ITEM-1:0] rec_nxt;
  logic [RECS_PER_ITEM-1:0] rec_valid_nxt;
  logic [RECS_PER_ITEM-1:0] rec_tuple_nxt;
  logic sw_done_nxt;
  sw_resp_t sw_resp_nxt;
  logic refused_nxt;
  logic overflow_nxt;
  logic occupancy_inc_nxt;
  logic [WAY_W:0] occupancy_dec_nxt;

  // sub-tables
  logic [SUBTABLES-1:0] s19_reads_r;
  logic [SUBTABLES-1:0][31:0] s19_value;
  logic [SUBTABLES-1:0] s20_reads_r;
  logic [SUBTABLES-1:0][SET_W-1:0] s20_set_r;
  logic [SUBTABLES-1:0][FP_W-1:0] s19_fp;
  logic [SUBTABLES-1:0][FP_W-1:0] s20_fp;
  flow_row_t [SUBTABLES-1:0] s20_row_r;
  cell_mask_t s20_match_r;
  cell_mask_t s20_live_r;
  cell_mask_t s20_refresh_r;
  logic [SUBTABLES-1:0] s20_forward;
  logic [SUBTABLES-1:0] s20_fp_equal_r;
  logic [SUBTABLES-1:0][SET_W-1:0] s21_set_r;
  flow_row_t [SUBTABLES-1:0] s21_row_r;
  cell_mask_t s21_own_r;
  cell_mask_t s21_fresh_r;
  logic [SUBTABLES-1:0] ram_rd_en;
  logic [SUBTABLES-1:0][SET_W-1:0] s17_set;
  logic [SUBTABLES-1:0] ram_wr_en;
  flow_row_t [SUBTABLES-1:0] ram_rd_data;

  shm_syn_flow_pipe u_pipe (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_valid                 (i_valid),
      .i_ctx                   (i_ctx),
      .i_lookup                (i_lookup),
      .i_flow_hash             (i_flow_hash),
      .i_info                  (i_info),
      .i_mac                   (i_mac),
      .i_handshake_ms          (i_handshake_ms),
      .i_idle_ms               (i_idle_ms),
      .i_close_ms              (i_close_ms),
      .i_s19_reads             (s19_reads_r),
      .i_s19_value             (s19_value),
      .o_s18_valid             (s18_valid_r),
      .o_s19_valid             (s19_valid_r),
      .o_s20_valid             (s20_valid_r),
      .o_s19_reads_any         (s19_reads_any),
      .o_s19_ms                (s19_ms),
      .o_s20_ctx               (s20_ctx_r),
      .o_s19_hash              (s19_hash_r),
      .o_s20_hash              (s20_hash_r),
      .o_s20_info              (s20_info_r),
      .o_s20_cookie_ok         (s20_cookie_ok),
      .o_s20_syn_cookie        (s20_syn_cookie_r),
      .o_s20_expiry_handshake  (s20_expiry_handshake_r),
      .o_s20_expiry_idle       (s20_expiry_idle_r),
      .o_s20_expiry_close      (s20_expiry_close_r),
      .o_s20_offset            (s20_offset_r),
      .o_s20_reset_value       (s20_reset_value_r),
      .o_s20_cookie_same       (s20_cookie_same_r),
      .o_s20_fwd_live_handshake(s20_fwd_live_handshake_r),
      .o_s20_fwd_live_idle     (s20_fwd_live_idle_r),
      .o_s20_fwd_live_close    (s20_fwd_live_close_r),
      .o_s20_fwd_refresh_idle  (s20_fwd_refresh_idle_r),
      .o_s20_fwd_refresh_close (s20_fwd_refresh_close_r),
      .o_s20_fwd_offset        (s20_fwd_offset_r),
      .o_s20_fwd_reset_value   (s20_fwd_reset_value_r),
      .o_s20_fwd_cookie_same   (s20_fwd_cookie_same_r),
      .o_s20_overflow_seen     (s20_overflow_seen),
      .i_decision              (decision_nxt),
      .i_rec                   (rec_nxt),
      .i_rec_valid             (rec_valid_nxt),
      .i_rec_tuple             (rec_tuple_nxt),
      .i_sw_done               (sw_done_nxt),
      .i_sw_resp               (sw_resp_nxt),
      .i_refused               (refused_nxt),
      .i_overflow              (overflow_nxt),
      .i_occupancy_inc         (occupancy_inc_nxt),
      .i_occupancy_dec         (occupancy_dec_nxt),
      .o_valid                 (s21_valid_r),
      .o_decision              (s21_decision_r),
      .o_rec_valid             (o_rec_valid),
      .o_rec                   (o_rec),
      .o_rec_tuple             (o_rec_tuple),
      .o_sw_done               (o_sw_done),
      .o_sw_resp               (o_sw_resp),
      .o_refused               (o_refused),
      .o_occupancy_inc         (o_occupancy_inc),
      .o_occupancy_dec         (o_occupancy_dec)
  );

  assign o_valid = s21_valid_r;
  assign o_decision = s21_decision_r;

  // The four sub-tables are identical instances with their index on a port, so one layout of
  // shm_syn_flow_table and one of its ram serve all four.
  for (genvar t = 0; t < SUBTABLES; t++) begin : g_subtable
    assign s19_fp[t] = hash_fp(s19_hash_r, t);
    assign s20_fp[t] = hash_fp(s20_hash_r, t);

    shm_syn_flow_table u_table (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_valid        (i_valid),
        .i_ctx          (i_ctx),
        .i_lookup       (i_lookup),
        .i_index        (SUB_W'(t)),
        .i_hash_set     (s17_hash_set[t]),
        .i_s18_valid    (s18_valid_r),
        .i_s19_valid    (s19_valid_r),
        .i_s20_valid    (s20_valid_r),
        .i_s19_reads_any(s19_reads_any),
        .i_s19_ms       (s19_ms),
        .i_s19_fp       (s19_fp[t]),
        .i_s20_fp       (s20_fp[t]),
        .i_idle_ms      (i_idle_ms),
        .i_close_ms     (i_close_ms),
        .o_rd_en        (ram_rd_en[t]),
        .o_rd_set       (s17_set[t]),
        .i_rd_row       (ram_rd_data[t]),
        .o_wr_en        (ram_wr_en[t]),
        .o_wr_set       (s21_set_r[t]),
        .o_wr_row       (s21_row_r[t]),
        .o_s19_reads    (s19_reads_r[t]),
        .o_s19_value    (s19_value[t]),
        .o_s20_reads    (s20_reads_r[t]),
        .o_s20_set      (s20_set_r[t]),
        .o_s20_row      (s20_row_r[t]),
        .o_s20_match    (s20_match_r[t]),
        .o_s20_live     (s20_live_r[t]),
        .o_s20_refresh  (s20_refresh_r[t]),
        .o_s20_forward  (s20_forward[t]),
        .o_s20_fp_equal (s20_fp_equal_r[t]),
        .o_s21_own      (s21_own_r[t]),
        .o_s21_fresh    (s21_fresh_r[t]),
        .i_write        (write_nxt[t]),
        .i_row          (row_nxt[t]),
        .i_own          (own_nxt[t]),
        .i_fresh        (fresh_nxt[t])
    );

    shm_ram_1r1w #(
        .DEPTH        (SETS),
        .WIDTH        (ROW_W),
        .LIVE_IN_FLOPS(1'b1)
    ) u_ram (
        .i_clk      (i_clk),
        .i_rd_en    (ram_rd_en[t]),
        .i_rd_addr  (s17_set[t]),
        .i_rd_access(1'b1),
        .o_rd_data  (ram_rd_data[t]),
        .i_wr_en    (ram_wr_en[t]),
        .i_wr_addr  (s21_set_r[t]),
        .i_wr_data  (s21_row_r[t])
    );
  end

  // s20 commit
  shm_syn_flow_commit u_commit (
      .i_valid             (s20_valid_r),
      .i_ctx               (s20_ctx_r),
      .i_info              (s20_info_r),
      .i_reads             (s20_reads_r),
      .i_set               (s20_set_r),
      .i_fp                (s20_fp),
      .i_cookie_ok         (s20_cookie_ok),
      .i_syn_cookie        (s20_syn_cookie_r),
      .i_expiry_handshake  (s20_expiry_handshake_r),
      .i_expiry_idle       (s20_expiry_idle_r),
      .i_expiry_close      (s20_expiry_close_r),
      .i_row               (s20_row_r),
      .i_match             (s20_match_r),
      .i_live              (s20_live_r),
      .i_refresh           (s20_refresh_r),
      .i_offset            (s20_offset_r),
      .i_reset_value       (s20_reset_value_r),
      .i_cookie_same       (s20_cookie_same_r),
      .i_forward           (s20_forward),
      .i_fwd_row           (s21_row_r),
      .i_fwd_own           (s21_own_r),
      .i_fwd_fresh         (s21_fresh_r),
      .i_fwd_fp_equal      (s20_fp_equal_r),
      .i_fwd_live_handshake(s20_fwd_live_handshake_r),
      .i_fwd_live_idle     (s20_fwd_live_idle_r),
      .i_fwd_live_close    (s20_fwd_live_close_r),
      .i_fwd_refresh_idle  (s20_fwd_refresh_idle_r),
      .i_fwd_refresh_close (s20_fwd_refresh_close_r),
      .i_fwd_offset        (s20_fwd_offset_r),
      .i_fwd_reset_value   (s20_fwd_reset_value_r),
      .i_fwd_cookie_same   (s20_fwd_cookie_same_r),
      .i_overflow_seen     (s20_overflow_seen),
      .o_decision          (decision_nxt),
      .o_write             (write_nxt),
      .o_row               (row_nxt),
      .o_own               (own_nxt),
      .o_fresh             (fresh_nxt),
      .o_rec               (rec_nxt),
      .o_rec_valid         (rec_valid_nxt),
      .o_rec_tuple         (rec_tuple_nxt),
      .o_sw_done           (sw_done_nxt),
      .o_sw_resp           (sw_resp_nxt),
      .o_refused           (refused_nxt),
      .o_overflow          (overflow_nxt),
      .o_occupancy_inc     (occupancy_inc_nxt),
      .o_occupancy_dec     (occupancy_dec_nxt)
  );

`ifndef SYNTHESIS
  logic s20_hdr;
  logic s20_scan;
  logic s20_init;
  logic s20_change;
  logic s20_failing_ack;
  logic s20_hit_changes;

  assign s20_hdr = s20_valid_r && (s20_ctx_r.kind == ITEM_HDR);
  assign s20_scan = s20_valid_r && (s20_ctx_r.kind == ITEM_SCAN);
  assign s20_init = s20_valid_r && (s20_ctx_r.kind == ITEM_INIT);
  assign s20_change = s20_valid_r && (|write_nxt);
  assign s20_failing_ack = s20_hdr && (s20_info_r.row == ROW_IN_ACK) && !s20_cookie_ok &&
      (!u_commit.hit || (u_commit.hit_entry.phase == PHASE_OPENING));
  assign s20_hit_changes = (u_commit.entry_nxt.phase != u_commit.hit_entry.phase) ||
      (u_commit.entry_nxt.fin_in != u_commit.hit_entry.fin_in) ||
      (u_commit.entry_nxt.fin_out != u_commit.hit_entry.fin_out) ||
      (u_commit.entry_nxt.value != u_commit.hit_entry.value) || u_commit.fresh;

  // table writes
  for (genvar t = 0; t < SUBTABLES; t++) begin : g_ram_checks
    a_write_item :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_wr_en[t] |-> $past(
        s20_valid_r && (s20_reads_r[t] || s20_init)
    ));
  end

  a_syn_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_hdr && (s20_info_r.row == ROW_IN_SYN)) |-> !s20_change);
  a_failing_ack_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s20_failing_ack |-> !s20_change);
  a_tracked_write_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_hdr && u_commit.update) |-> s20_hit_changes);
  a_no_lookup_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_valid_r && (s20_reads_r == '0) && !s20_init) |-> !s20_change);
  a_scan_write_releases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_scan && s20_change) |-> (|u_commit.scan_ways));

  // no flow stored twice
  a_flow_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s20_valid_r |-> ($countones(
      u_commit.match
  ) <= 1));

  // commit choices
  a_target_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s20_valid_r |-> ($countones(
      u_commit.target_ways
  ) <= 1));
  a_insert_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_valid_r && occupancy_inc_nxt) |-> $onehot(
      u_commit.target_ways
  ));
  a_write_or_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s20_valid_r |-> ((u_commit.target_ways & u_commit.clear_ways) == '0));
  a_scan_own_subtable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s20_scan |-> ((u_commit.clear_ways & ~u_commit.scan_ways) == '0));
  a_learned_outbound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_hdr && u_commit.insert && u_commit.entry_nxt.learned) |-> s20_info_r.outbound);
  a_opening_by_cookie :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_valid_r && (u_commit.insert || u_commit.reuse) &&
                    (u_commit.entry_nxt.phase == PHASE_OPENING)) |->
                   (s20_hdr && (s20_info_r.row == ROW_IN_ACK) && s20_cookie_ok));

  // records
  a_item_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_valid_r && !s20_scan) |-> ($countones(
      rec_valid_nxt
  ) <= 2));
  a_refused_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_valid_r && overflow_nxt) |-> refused_nxt);
`endif

endmodule
