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
    /* verilator lint_off UNUSEDSIGNAL */  // the cookie keeps only the low mac bits
    input  logic       [       HASH_W-1:0] i_mac,
    /* verilator lint_on UNUSEDSIGNAL */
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

  function automatic flow_row_t forward(flow_row_t row, set_t set, logic wr_en, set_t wr_set,
                                        flow_row_t wr_row);
    return (wr_en && (wr_set == set)) ? wr_row : row;
  endfunction

  function automatic logic below(logic [MS_BITS-1:0] remaining, logic [TIMEOUT_W-1:0] limit);
    return remaining < MS_BITS'(limit);
  endfunction

  function automatic logic [TIMEOUT_W-1:0] refresh_limit(logic [TIMEOUT_W-1:0] timeout);
    return timeout - (timeout >> 3);
  endfunction

  // s17 item
  logic s17_scan;
  logic s17_init;
  logic s17_lookup;
  logic [SUB_W-1:0] s17_scan_subtable;
  set_t s17_maint_set;
  logic [SUBTABLES-1:0] s17_reads;
  logic [SUBTABLES-1:0][SET_W-1:0] s17_set;

  assign s17_scan = i_valid && (i_ctx.kind == ITEM_SCAN);
  assign s17_init = i_valid && (i_ctx.kind == ITEM_INIT);
  assign s17_lookup = i_valid && i_lookup && ((i_ctx.kind == ITEM_HDR) || (i_ctx.kind == ITEM_SW));
  assign s17_scan_subtable = i_ctx.maint_pos[SCAN_POS_W-1-:SUB_W];

  if (SET_BITS > 0) begin : g_maint_set
    assign s17_maint_set = i_ctx.maint_pos[SET_BITS-1:0];
  end else begin : g_one_set
    assign s17_maint_set = '0;
  end

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      s17_reads[t] = s17_lookup || (s17_scan && (s17_scan_subtable == SUB_W'(t)));
      s17_set[t]   = (s17_scan || s17_init) ? s17_maint_set : hash_set(i_flow_hash, t);
    end
  end

  // stage registers
  logic s18_valid_r;
  logic s19_valid_r;
  logic s20_valid_r;
  logic [SUBTABLES-1:0] s18_reads_r;
  logic [SUBTABLES-1:0] s19_reads_r;
  logic [SUBTABLES-1:0] s20_reads_r;
  item_ctx_t s18_ctx_r;
  item_ctx_t s19_ctx_r;
  item_ctx_t s20_ctx_r;
  logic [SUBTABLES-1:0][SET_W-1:0] s18_set_r;
  logic [SUBTABLES-1:0][SET_W-1:0] s19_set_r;
  logic [SUBTABLES-1:0][SET_W-1:0] s20_set_r;
  logic [HASH_W-1:0] s18_hash_r;
  logic [HASH_W-1:0] s19_hash_r;
  logic [HASH_W-1:0] s20_hash_r;
  logic s18_lookup_r;
  logic s19_lookup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s18_valid_r  <= 1'b0;
      s19_valid_r  <= 1'b0;
      s20_valid_r  <= 1'b0;
      s18_reads_r  <= '0;
      s19_reads_r  <= '0;
      s20_reads_r  <= '0;
      s18_lookup_r <= 1'b0;
      s19_lookup_r <= 1'b0;
    end else begin
      s18_valid_r  <= i_valid;
      s19_valid_r  <= s18_valid_r;
      s20_valid_r  <= s19_valid_r;
      s18_reads_r  <= s17_reads;
      s19_reads_r  <= s18_reads_r;
      s20_reads_r  <= s19_reads_r;
      s18_lookup_r <= s17_lookup;
      s19_lookup_r <= s18_lookup_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s18_ctx_r <= i_ctx;
      s18_set_r <= s17_set;
    end
    if (s18_valid_r) begin
      s19_ctx_r <= s18_ctx_r;
      s19_set_r <= s18_set_r;
    end
    if (s19_valid_r) begin
      s20_ctx_r <= s19_ctx_r;
      s20_set_r <= s19_set_r;
    end
    if (s17_lookup) begin
      s18_hash_r <= i_flow_hash;
    end
    if (s18_lookup_r) begin
      s19_hash_r <= s18_hash_r;
    end
    if (s19_lookup_r) begin
      s20_hash_r <= s19_hash_r;
    end
  end

  // write registers of s21 and s22
  logic [SUBTABLES-1:0] s21_wr_r;
  logic [SUBTABLES-1:0][SET_W-1:0] s21_set_r;
  flow_row_t [SUBTABLES-1:0] s21_row_r;
  cell_mask_t s21_own_r;
  cell_mask_t s21_fresh_r;
  logic [SUBTABLES-1:0] s22_wr_r;
  logic [SUBTABLES-1:0][SET_W-1:0] s22_set_r;
  flow_row_t [SUBTABLES-1:0] s22_row_r;

  // flow table
  // the stage flops hold power-up values until the first reset edge, so reset gates both enables
  logic [SUBTABLES-1:0] ram_rd_en;
  logic [SUBTABLES-1:0] ram_wr_en;
  flow_row_t [SUBTABLES-1:0] ram_rd_data;

  for (genvar t = 0; t < SUBTABLES; t++) begin : g_subtable
    assign ram_rd_en[t] = i_rst_n && s17_reads[t];
    assign ram_wr_en[t] = i_rst_n && s21_wr_r[t];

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

  // forwarding distances
  // a read issued at s17 in cycle c sees the writes issued up to c-1, so it lacks the four items
  // ahead. at s18 the items four and three ahead sit in the s22 and s21 write registers, at s19
  // the item two ahead is in s21, and at s20 the item one ahead is in s21.
  flow_row_t [SUBTABLES-1:0] s18_row;
  flow_row_t [SUBTABLES-1:0] s19_row_r;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      s18_row[t] = forward(
        forward(
          ram_rd_data[t], s18_set_r[t], s22_wr_r[t], s22_set_r[t], s22_row_r[t]
        ),
        s18_set_r[t],
        s21_wr_r[t],
        s21_set_r[t],
        s21_row_r[t]
      );
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < SUBTABLES; t++) begin
      if (s18_reads_r[t]) begin
        s19_row_r[t] <= s18_row[t];
      end
    end
  end

  // s19 figures per way
  flow_row_t [SUBTABLES-1:0] s19_row;
  logic [SUBTABLES-1:0][FP_W-1:0] s19_fp;
  logic [SUBTABLES-1:0][FP_W-1:0] s20_fp;
  logic [MS_BITS-1:0] s19_ms;
  logic [TIMEOUT_W-1:0] idle_limit;
  logic [TIMEOUT_W-1:0] close_limit;
  cell_mask_t s19_match;
  cell_mask_t s19_live;
  cell_mask_t s19_refresh;
  logic [31:0] s19_value;

  assign s19_ms = s19_ctx_r.ms;
  assign idle_limit = refresh_limit(i_idle_ms);
  assign close_limit = refresh_limit(i_close_ms);

  always_comb begin
    s19_value = '0;
    for (int t = 0; t < SUBTABLES; t++) begin
      s19_fp[t]  = hash_fp(s19_hash_r, t);
      s20_fp[t]  = hash_fp(s20_hash_r, t);
      s19_row[t] = forward(s19_row_r[t], s19_set_r[t], s21_wr_r[t], s21_set_r[t], s21_row_r[t]);
      for (int w = 0; w < WAYS; w++) begin
        logic [MS_BITS-1:0] remaining;
        remaining = s19_row[t][w].expiry - s19_ms;
        s19_match[t][w] = s19_reads_r[t] && s19_row[t][w].valid && (s19_row[t][w].fp == s19_fp[t]);
        s19_live[t][w] = s19_row[t][w].valid && expiry_live(s19_row[t][w].expiry, s19_ms);
        case (s19_row[t][w].phase)
          PHASE_OPEN: s19_refresh[t][w] = below(remaining, idle_limit);
          PHASE_CLOSING: s19_refresh[t][w] = below(remaining, close_limit);
          default: s19_refresh[t][w] = 1'b0;
        endcase

        // no flow is held in two ways, so at most one valid way of the four sets matches
        if (s19_match[t][w]) begin
          s19_value |= s19_row[t][w].value;
        end
      end
    end
  end

  // s19 figures against the item one ahead
  // the item at s20 can write only its own flow into a way, with expiry now plus the timeout of
  // the new phase, so these few compares stand for every way that it may write
  logic [SUBTABLES-1:0] s19_same_set;
  logic [SUBTABLES-1:0] s19_fp_equal;
  logic [MS_BITS-1:0] s20_expiry_handshake_r;
  logic [MS_BITS-1:0] s20_expiry_idle_r;
  logic [MS_BITS-1:0] s20_expiry_close_r;
  item_info_t s20_info_r;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      s19_same_set[t] = s19_set_r[t] == s20_set_r[t];
      s19_fp_equal[t] = s19_fp[t] == s20_fp[t];
    end
  end

  // s20 registers
  logic s19_reads_any;
  logic s19_mac;
  logic [SUBTABLES-1:0] s20_same_set_r;
  logic [SUBTABLES-1:0] s20_fp_equal_r;
  flow_row_t [SUBTABLES-1:0] s20_row_r;
  cell_mask_t s20_match_r;
  cell_mask_t s20_live_r;
  cell_mask_t s20_refresh_r;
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
  logic s20_cookie_ok_r;
  logic [31:0] s20_syn_cookie_r;

  assign s19_reads_any = |s19_reads_r;
  assign s19_mac = s19_valid_r && i_info.mac_needed;

  always_ff @(posedge i_clk) begin
    if (s19_valid_r) begin
      s20_info_r <= i_info;
    end
    for (int t = 0; t < SUBTABLES; t++) begin
      if (s19_reads_r[t]) begin
        s20_row_r[t] <= s19_row[t];
        s20_match_r[t] <= s19_match[t];
        s20_live_r[t] <= s19_live[t];
        s20_refresh_r[t] <= s19_refresh[t];
      end
    end
    if (s19_reads_any) begin
      s20_same_set_r <= s19_same_set;
      s20_fp_equal_r <= s19_fp_equal;
      s20_expiry_handshake_r <= s19_ms + MS_BITS'(i_handshake_ms);
      s20_expiry_idle_r <= s19_ms + MS_BITS'(i_idle_ms);
      s20_expiry_close_r <= s19_ms + MS_BITS'(i_close_ms);
      s20_offset_r <= i_info.seq - s19_value;
      s20_reset_value_r <= s19_value + 32'd1;
      s20_cookie_same_r <= i_info.cookie_rx == s19_value;
      s20_fwd_live_handshake_r <= expiry_live(s20_expiry_handshake_r, s19_ms);
      s20_fwd_live_idle_r <= expiry_live(s20_expiry_idle_r, s19_ms);
      s20_fwd_live_close_r <= expiry_live(s20_expiry_close_r, s19_ms);
      s20_fwd_refresh_idle_r <= below(s20_expiry_idle_r - s19_ms, idle_limit);
      s20_fwd_refresh_close_r <= below(s20_expiry_close_r - s19_ms, close_limit);
      s20_fwd_offset_r <= i_info.seq - s20_info_r.cookie_rx;
      s20_fwd_reset_value_r <= s20_info_r.cookie_rx + 32'd1;
      s20_fwd_cookie_same_r <= i_info.cookie_rx == s20_info_r.cookie_rx;
    end
    if (s19_mac) begin
      s20_cookie_ok_r  <= i_info.cookie_rx[MAC_BITS-1:0] == i_mac[MAC_BITS-1:0];
      s20_syn_cookie_r <= {s19_ctx_r.slot[0], i_info.syn_options, i_mac[MAC_BITS-1:0]};
    end
  end

  // s20 commit
  logic [SUBTABLES-1:0] s20_forward;
  logic s20_overflow_seen;
  logic overflow_seen_r;
  logic [MS_BITS-1:0] overflow_ms_r;
  logic s20_cookie_ok;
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

  assign s20_forward = s21_wr_r & s20_same_set_r & s20_reads_r;
  assign s20_overflow_seen = overflow_seen_r && (overflow_ms_r == s20_ctx_r.ms);
  assign s20_cookie_ok = s20_info_r.mac_needed && s20_cookie_ok_r;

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

  // s21 and s22 registers
  logic s20_hdr;
  logic s21_valid_r;
  decision_t s21_decision_r;
  record_t [RECS_PER_ITEM-1:0] s21_rec_r;
  logic [RECS_PER_ITEM-1:0] s21_rec_valid_r;
  logic [RECS_PER_ITEM-1:0] s21_rec_tuple_r;
  logic s21_sw_done_r;
  sw_resp_t s21_sw_resp_r;
  logic s21_refused_r;
  logic s21_occupancy_inc_r;
  logic [WAY_W:0] s21_occupancy_dec_r;

  assign s20_hdr = s20_valid_r && (s20_ctx_r.kind == ITEM_HDR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s21_valid_r <= 1'b0;
      s21_wr_r <= '0;
      s22_wr_r <= '0;
      s21_rec_valid_r <= '0;
      s21_sw_done_r <= 1'b0;
      s21_refused_r <= 1'b0;
      s21_occupancy_inc_r <= 1'b0;
      s21_occupancy_dec_r <= '0;
      overflow_seen_r <= 1'b0;
    end else begin
      s21_valid_r <= s20_valid_r;
      s21_wr_r <= s20_valid_r ? write_nxt : '0;
      s22_wr_r <= s21_wr_r;
      s21_rec_valid_r <= s20_valid_r ? rec_valid_nxt : '0;
      s21_sw_done_r <= s20_valid_r && sw_done_nxt;
      s21_refused_r <= s20_valid_r && refused_nxt;
      s21_occupancy_inc_r <= s20_valid_r && occupancy_inc_nxt;
      s21_occupancy_dec_r <= s20_valid_r ? occupancy_dec_nxt : '0;
      if (s20_valid_r && overflow_nxt) begin
        overflow_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < SUBTABLES; t++) begin
      if (s20_valid_r && write_nxt[t]) begin
        s21_set_r[t]   <= s20_set_r[t];
        s21_row_r[t]   <= row_nxt[t];
        s21_own_r[t]   <= own_nxt[t];
        s21_fresh_r[t] <= fresh_nxt[t];
      end
      if (s21_wr_r[t]) begin
        s22_set_r[t] <= s21_set_r[t];
        s22_row_r[t] <= s21_row_r[t];
      end
    end
    if (s20_hdr) begin
      s21_decision_r <= decision_nxt;
    end
    if (s20_valid_r && (|rec_valid_nxt)) begin
      s21_rec_r <= rec_nxt;
      s21_rec_tuple_r <= rec_tuple_nxt;
    end
    if (s20_valid_r && sw_done_nxt) begin
      s21_sw_resp_r <= sw_resp_nxt;
    end
    if (s20_valid_r && overflow_nxt) begin
      overflow_ms_r <= s20_ctx_r.ms;
    end
  end

  assign o_valid = s21_valid_r;
  assign o_decision = s21_decision_r;
  assign o_rec = s21_rec_r;
  assign o_rec_valid = s21_rec_valid_r;
  assign o_rec_tuple = s21_rec_tuple_r & s21_rec_valid_r;
  assign o_sw_done = s21_sw_done_r;
  assign o_sw_resp = s21_sw_resp_r;
  assign o_refused = s21_refused_r;
  assign o_occupancy_inc = s21_occupancy_inc_r;
  assign o_occupancy_dec = s21_occupancy_dec_r;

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

  logic s20_scan;
  logic s20_init;
  logic s20_change;
  logic s20_failing_ack;
  logic s20_hit_changes;

  assign s20_scan = s20_valid_r && (s20_ctx_r.kind == ITEM_SCAN);
  assign s20_init = s20_valid_r && (s20_ctx_r.kind == ITEM_INIT);
  assign s20_change = s20_valid_r && (|write_nxt);
  assign s20_failing_ack = s20_hdr && (s20_info_r.row == ROW_IN_ACK) && !s20_cookie_ok &&
      (!u_commit.hit || (u_commit.hit_entry.phase == PHASE_OPENING));
  assign s20_hit_changes = (u_commit.entry_nxt.phase != u_commit.hit_entry.phase) ||
      (u_commit.entry_nxt.fin_in != u_commit.hit_entry.fin_in) ||
      (u_commit.entry_nxt.fin_out != u_commit.hit_entry.fin_out) ||
      (u_commit.entry_nxt.value != u_commit.hit_entry.value) || u_commit.fresh;

  // ram enables
  for (genvar t = 0; t < SUBTABLES; t++) begin : g_ram_checks
    a_read_item :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ram_rd_en[t] |-> (s17_lookup || s17_scan));
    a_write_item :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_wr_en[t] |-> $past(
        s20_valid_r && (s20_reads_r[t] || s20_init)
    ));
    a_row_fps_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s21_wr_r[t] |-> fps_unique(
        s21_row_r[t]
    ));
    a_row_states :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s21_wr_r[t] |-> states_legal(
        s21_row_r[t]
    ));
  end

  a_init_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s17_init |-> (ram_rd_en == '0));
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

  // records and results
  a_records_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s21_rec_valid_r & (s21_rec_valid_r + 1'b1)) == '0);
  a_item_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_valid_r && !s20_scan) |-> ($countones(
      rec_valid_nxt
  ) <= 2));
  a_sw_done_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s21_sw_done_r |-> $past(
      s20_valid_r && (s20_ctx_r.kind == ITEM_SW)
  ));
  a_occupancy_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s21_occupancy_inc_r |-> (s21_occupancy_dec_r <= 1));
  a_refused_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s20_valid_r && overflow_nxt) |-> refused_nxt);
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        s18_valid_r,
        s19_valid_r,
        s20_valid_r,
        s21_valid_r,
        s21_wr_r,
        s22_wr_r,
        s21_rec_valid_r,
        s21_sw_done_r,
        s21_refused_r,
        s21_occupancy_inc_r,
        s21_occupancy_dec_r,
        overflow_seen_r
      }
  ));
`endif

endmodule
