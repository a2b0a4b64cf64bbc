module shm_syn_props
  import shm_syn_pkg::*;
(
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    // table writes and records at s21
    input logic        [    SUBTABLES-1:0]            i_wr_en,
    input logic        [    SUBTABLES-1:0][SET_W-1:0] i_wr_set,
    input flow_row_t   [    SUBTABLES-1:0]            i_wr_row,
    input record_t     [RECS_PER_ITEM-1:0]            i_rec,
    input logic        [RECS_PER_ITEM-1:0]            i_rec_valid,
    // item at s19
    input logic                                       i_s19_valid,
    input logic        [    TIMEOUT_W-1:0]            i_s19_idle_ms,
    input logic        [    TIMEOUT_W-1:0]            i_s19_close_ms,
    // item at s20 and the commit stage
    input logic                                       i_s20_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // kind, time and scan position of the context only
    input item_ctx_t                                  i_s20_ctx,
    input item_info_t                                 i_s20_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [       HASH_W-1:0]            i_s20_hash,
    input logic        [    SUBTABLES-1:0]            i_s20_reads,
    input flow_row_t   [    SUBTABLES-1:0]            i_commit_row,
    input logic        [    SUBTABLES-1:0][ WAYS-1:0] i_commit_match,
    input logic        [    SUBTABLES-1:0][ WAYS-1:0] i_commit_live,
    input logic        [    SUBTABLES-1:0][ WAYS-1:0] i_commit_refresh,
    input logic        [    SUBTABLES-1:0][ WAYS-1:0] i_commit_hit_ways,
    input logic                                       i_commit_hit,
    input flow_entry_t                                i_commit_hit_entry,
    input logic                                       i_commit_full,
    input logic        [             31:0]            i_decide_offset,
    input logic        [             31:0]            i_decide_reset_value,
    input logic                                       i_decide_cookie_same,
    // scanner premise
    input logic        [      MS_BITS-1:0]            i_ms,
    input logic        [SCAN_INTERVAL_W-1:0]          i_scan_interval,
    input logic                                       i_busy,
    input logic                                       i_scan_due,
    input logic        [  EVT_COUNT_W-1:0]            i_evt_count
);

  /* verilator lint_off UNUSEDSIGNAL */  // the set and fingerprint are in the rows already
  logic      [SUBTABLES-1:0]                       ref_reads;
  logic      [SUBTABLES-1:0][SET_W-1:0]            ref_set;
  logic      [SUBTABLES-1:0][ FP_W-1:0]            ref_fp;
  /* verilator lint_on UNUSEDSIGNAL */
  flow_row_t [SUBTABLES-1:0]                       ref_row;
  logic      [SUBTABLES-1:0][ WAYS-1:0]            ref_match;
  logic      [SUBTABLES-1:0][ WAYS-1:0]            ref_live;
  logic      [SUBTABLES-1:0][ WAYS-1:0]            ref_refresh;
  logic                                            ref_hit;
  flow_entry_t                                     ref_hit_entry;
  logic                                            ref_full;
  logic                                            flows_once;
  logic                                            release_late;
  logic                                            release_lag;
  logic                                            records_ok;

  shm_syn_shadow u_shadow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (1'b0),
      .i_wr_en        (i_wr_en),
      .i_wr_set       (i_wr_set),
      .i_wr_row       (i_wr_row),
      .i_rec          (i_rec),
      .i_rec_valid    (i_rec_valid),
      .i_s19_valid    (i_s19_valid),
      .i_s19_idle_ms  (i_s19_idle_ms),
      .i_s19_close_ms (i_s19_close_ms),
      .i_s20_valid    (i_s20_valid),
      .i_s20_kind     (i_s20_ctx.kind),
      .i_s20_lookup   (i_s20_info.lookup),
      .i_s20_maint_pos(i_s20_ctx.maint_pos),
      .i_s20_hash     (i_s20_hash),
      .i_s20_ms       (i_s20_ctx.ms),
      .i_ms           (i_ms),
      .i_scan_interval(i_scan_interval),
      .i_busy         (i_busy),
      .i_scan_due     (i_scan_due),
      .i_evt_count    (i_evt_count),
      .o_reads        (ref_reads),
      .o_set          (ref_set),
      .o_fp           (ref_fp),
      .o_row          (ref_row),
      .o_match        (ref_match),
      .o_live         (ref_live),
      .o_refresh      (ref_refresh),
      .o_hit          (ref_hit),
      .o_hit_entry    (ref_hit_entry),
      .o_full         (ref_full),
      .o_flows_once   (flows_once),
      .o_release_late (release_late),
      .o_release_lag  (release_lag),
      .o_records_ok   (records_ok)
  );

  logic s20_lookup;
  logic rows_equal;
  logic ways_equal;

  assign s20_lookup = i_s20_valid && i_s20_info.lookup &&
      ((i_s20_ctx.kind == ITEM_HDR) || (i_s20_ctx.kind == ITEM_SW));

  always_comb begin
    rows_equal = 1'b1;
    ways_equal = (!s20_lookup || (i_commit_match == ref_match)) && (i_commit_live == ref_live);
    for (int t = 0; t < SUBTABLES; t++) begin
      if (ref_reads[t] && (i_commit_row[t] != ref_row[t])) begin
        rows_equal = 1'b0;
      end
      for (int w = 0; w < WAYS; w++) begin
        if (i_commit_hit_ways[t][w] && (i_commit_refresh[t][w] != ref_refresh[t][w])) begin
          ways_equal = 1'b0;
        end
      end
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // forwarded state
  p_forward_reads :
  assert property (i_s20_valid |-> i_s20_reads == ref_reads);
  p_forward_rows :
  assert property (i_s20_valid |-> rows_equal);
  p_forward_ways :
  assert property (i_s20_valid |-> ways_equal);
  p_forward_full :
  assert property (i_s20_valid |-> i_commit_full == ref_full);
  p_forward_value :
  assert property (s20_lookup && ref_hit && (ref_hit_entry.phase == PHASE_OPENING)
                   |-> (i_decide_offset == i_s20_info.seq - ref_hit_entry.value) &&
                       (i_decide_reset_value == ref_hit_entry.value + 32'd1) &&
                       (i_decide_cookie_same == (i_s20_info.cookie_rx == ref_hit_entry.value)));

  // no flow twice
  p_flows_once :
  assert property (flows_once);

  // expiry and release
  p_hit_live :
  assert property (s20_lookup |-> i_commit_hit == ref_hit);
  p_hit_entry :
  assert property (s20_lookup && ref_hit |-> i_commit_hit_entry == ref_hit_entry);
  p_release_bound :
  assert property (!release_late);
  p_release_lag :
  assert property (!release_lag);

  // records
  p_records_pair :
  assert property (records_ok);

endmodule

bind shm_syn_top shm_syn_props u_syn_props (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_wr_en(u_flow.ram_wr_en),
    .i_wr_set(u_flow.s21_set_r),
    .i_wr_row(u_flow.s21_row_r),
    .i_rec(flow_rec),
    .i_rec_valid(flow_rec_valid),
    .i_s19_valid(u_flow.s19_valid_r),
    .i_s19_idle_ms(u_flow.i_idle_ms),
    .i_s19_close_ms(u_flow.i_close_ms),
    .i_s20_valid(u_flow.s20_valid_r),
    .i_s20_ctx(u_flow.s20_ctx_r),
    .i_s20_info(u_flow.s20_info_r),
    .i_s20_hash(u_flow.s20_hash_r),
    .i_s20_reads(u_flow.s20_reads_r),
    .i_commit_row(u_flow.u_commit.row),
    .i_commit_match(u_flow.u_commit.match),
    .i_commit_live(u_flow.u_commit.live),
    .i_commit_refresh(u_flow.u_commit.refresh),
    .i_commit_hit_ways(u_flow.u_commit.hit_ways),
    .i_commit_hit(u_flow.u_commit.hit),
    .i_commit_hit_entry(u_flow.u_commit.hit_entry),
    .i_commit_full(u_flow.u_commit.full),
    .i_decide_offset(u_flow.u_commit.u_decide.i_offset),
    .i_decide_reset_value(u_flow.u_commit.u_decide.i_reset_value),
    .i_decide_cookie_same(u_flow.u_commit.u_decide.i_cookie_same),
    .i_ms(ms_now),
    .i_scan_interval(scan_interval),
    .i_busy(hdr_accept || sw_taken),
    .i_scan_due(u_age.u_sched.scan_due_r != '0),
    .i_evt_count(evt_count)
);
