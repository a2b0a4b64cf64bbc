module shm_syn_flow_pipe
  import shm_syn_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_valid,
    input  item_ctx_t                            i_ctx,
    input  logic                                 i_lookup,
    input  logic       [       HASH_W-1:0]       i_flow_hash,
    input  item_info_t                           i_info,
    /* verilator lint_off UNUSEDSIGNAL */  // the cookie keeps only the low mac bits
    input  logic       [       HASH_W-1:0]       i_mac,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [    TIMEOUT_W-1:0]       i_handshake_ms,
    input  logic       [    TIMEOUT_W-1:0]       i_idle_ms,
    input  logic       [    TIMEOUT_W-1:0]       i_close_ms,
    input  logic       [    SUBTABLES-1:0]       i_s19_reads,
    input  logic       [    SUBTABLES-1:0][31:0] i_s19_value,
    output logic                                 o_s18_valid,
    output logic                                 o_s19_valid,
    output logic                                 o_s20_valid,
    output logic                                 o_s19_reads_any,
    output logic       [      MS_BITS-1:0]       o_s19_ms,
    output item_ctx_t                            o_s20_ctx,
    output logic       [       HASH_W-1:0]       o_s19_hash,
    output logic       [       HASH_W-1:0]       o_s20_hash,
    output item_info_t                           o_s20_info,
    output logic                                 o_s20_cookie_ok,
    output logic       [             31:0]       o_s20_syn_cookie,
    output logic       [      MS_BITS-1:0]       o_s20_expiry_handshake,
    output logic       [      MS_BITS-1:0]       o_s20_expiry_idle,
    output logic       [      MS_BITS-1:0]       o_s20_expiry_close,
    output logic       [             31:0]       o_s20_offset,
    output logic       [             31:0]       o_s20_reset_value,
    output logic                                 o_s20_cookie_same,
    output logic                                 o_s20_fwd_live_handshake,
    output logic                                 o_s20_fwd_live_idle,
    output logic                                 o_s20_fwd_live_close,
    output logic                                 o_s20_fwd_refresh_idle,
    output logic                                 o_s20_fwd_refresh_close,
    output logic       [             31:0]       o_s20_fwd_offset,
    output logic       [             31:0]       o_s20_fwd_reset_value,
    output logic                                 o_s20_fwd_cookie_same,
    output logic                                 o_s20_overflow_seen,
    input  decision_t                            i_decision,
    input  record_t    [RECS_PER_ITEM-1:0]       i_rec,
    input  logic       [RECS_PER_ITEM-1:0]       i_rec_valid,
    input  logic       [RECS_PER_ITEM-1:0]       i_rec_tuple,
    input  logic                                 i_sw_done,
    input  sw_resp_t                             i_sw_resp,
    input  logic                                 i_refused,
    input  logic                                 i_overflow,
    input  logic                                 i_occupancy_inc,
    input  logic       [          WAY_W:0]       i_occupancy_dec,
    output logic                                 o_valid,
    output decision_t                            o_decision,
    output logic       [RECS_PER_ITEM-1:0]       o_rec_valid,
    output record_t    [RECS_PER_ITEM-1:0]       o_rec,
    output logic       [RECS_PER_ITEM-1:0]       o_rec_tuple,
    output logic                                 o_sw_done,
    output sw_resp_t                             o_sw_resp,
    output logic                                 o_refused,
    output logic                                 o_occupancy_inc,
    output logic       [          WAY_W:0]       o_occupancy_dec
);

  // s17 item
  logic s17_lookup;

  assign s17_lookup = i_valid && i_lookup && ((i_ctx.kind == ITEM_HDR) || (i_ctx.kind == ITEM_SW));

  // stage registers
  logic s18_valid_r;
  logic s19_valid_r;
  logic s20_valid_r;
  item_ctx_t s18_ctx_r;
  item_ctx_t s19_ctx_r;
  item_ctx_t s20_ctx_r;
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
      s18_lookup_r <= 1'b0;
      s19_lookup_r <= 1'b0;
    end else begin
      s18_valid_r  <= i_valid;
      s19_valid_r  <= s18_valid_r;
      s20_valid_r  <= s19_valid_r;
      s18_lookup_r <= s17_lookup;
      s19_lookup_r <= s18_lookup_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s18_ctx_r <= i_ctx;
    end
    if (s18_valid_r) begin
      s19_ctx_r <= s18_ctx_r;
    end
    if (s19_valid_r) begin
      s20_ctx_r <= s19_ctx_r;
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

  assign o_s18_valid = s18_valid_r;
  assign o_s19_valid = s19_valid_r;
  assign o_s20_valid = s20_valid_r;
  assign o_s20_ctx   = s20_ctx_r;
  assign o_s19_hash  = s19_hash_r;
  assign o_s20_hash  = s20_hash_r;

  // s19 figures of the item
  logic [MS_BITS-1:0] s19_ms;
  logic [TIMEOUT_W-1:0] idle_limit;
  logic [TIMEOUT_W-1:0] close_limit;
  logic [31:0] s19_value;
  logic s19_reads_any;
  logic s19_mac;

  assign s19_ms = s19_ctx_r.ms;
  assign idle_limit = refresh_limit(i_idle_ms);
  assign close_limit = refresh_limit(i_close_ms);
  assign s19_reads_any = |i_s19_reads;
  assign s19_mac = s19_valid_r && i_info.mac_needed;

  always_comb begin
    s19_value = '0;
    for (int t = 0; t < SUBTABLES; t++) begin
      s19_value |= i_s19_value[t];
    end
  end

  assign o_s19_ms = s19_ms;
  assign o_s19_reads_any = s19_reads_any;

  // s20 registers
  // the item at s20 can write only its own flow into a way, with expiry now plus the timeout of
  // the new phase, so these few figures stand for every way that it may write
  item_info_t s20_info_r;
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
  logic s20_cookie_ok_r;
  logic [31:0] s20_syn_cookie_r;

  always_ff @(posedge i_clk) begin
    if (s19_valid_r) begin
      s20_info_r <= i_info;
    end
    if (s19_reads_any) begin
      s20_expiry_handshake_r <= s19_ms + MS_BITS'(i_handshake_ms);
      s20_expiry_idle_r <= s19_ms + MS_BITS'(i_idle_ms);
      s20_expiry_close_r <= s19_ms + MS_BITS'(i_close_ms);
      s20_offset_r <= i_info.seq - s19_value;
      s20_reset_value_r <= s19_value + 32'd1;
      s20_cookie_same_r <= i_info.cookie_rx == s19_value;
      s20_fwd_live_handshake_r <= expiry_live(s20_expiry_handshake_r, s19_ms);
      s20_fwd_live_idle_r <= expiry_live(s20_expiry_idle_r, s19_ms);
      s20_fwd_live_close_r <= expiry_live(s20_expiry_close_r, s19_ms);
      s20_fwd_refresh_idle_r <= remaining_below(s20_expiry_idle_r - s19_ms, idle_limit);
      s20_fwd_refresh_close_r <= remaining_below(s20_expiry_close_r - s19_ms, close_limit);
      s20_fwd_offset_r <= i_info.seq - s20_info_r.cookie_rx;
      s20_fwd_reset_value_r <= s20_info_r.cookie_rx + 32'd1;
      s20_fwd_cookie_same_r <= i_info.cookie_rx == s20_info_r.cookie_rx;
    end
    if (s19_mac) begin
      s20_cookie_ok_r  <= i_info.cookie_rx[MAC_BITS-1:0] == i_mac[MAC_BITS-1:0];
      s20_syn_cookie_r <= {s19_ctx_r.slot[0], i_info.syn_options, i_mac[MAC_BITS-1:0]};
    end
  end

  // s20 figures for the commit
  logic overflow_seen_r;
  logic [MS_BITS-1:0] overflow_ms_r;

  assign o_s20_info = s20_info_r;
  assign o_s20_cookie_ok = s20_info_r.mac_needed && s20_cookie_ok_r;
  assign o_s20_syn_cookie = s20_syn_cookie_r;
  assign o_s20_expiry_handshake = s20_expiry_handshake_r;
  assign o_s20_expiry_idle = s20_expiry_idle_r;
  assign o_s20_expiry_close = s20_expiry_close_r;
  assign o_s20_offset = s20_offset_r;
  assign o_s20_reset_value = s20_reset_value_r;
  assign o_s20_cookie_same = s20_cookie_same_r;
  assign o_s20_fwd_live_handshake = s20_fwd_live_handshake_r;
  assign o_s20_fwd_live_idle = s20_fwd_live_idle_r;
  assign o_s20_fwd_live_close = s20_fwd_live_close_r;
  assign o_s20_fwd_refresh_idle = s20_fwd_refresh_idle_r;
  assign o_s20_fwd_refresh_close = s20_fwd_refresh_close_r;
  assign o_s20_fwd_offset = s20_fwd_offset_r;
  assign o_s20_fwd_reset_value = s20_fwd_reset_value_r;
  assign o_s20_fwd_cookie_same = s20_fwd_cookie_same_r;
  assign o_s20_overflow_seen = overflow_seen_r && (overflow_ms_r == s20_ctx_r.ms);

  // s21 registers
  logic s20_hdr;
  logic s21_valid_r;
  decision_t s21_decision_r;
  record_t [RECS_PER_ITEM-1:0] s21_rec_r;
  record_t [RECS_PER_ITEM-1:0] rec_held_r;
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
      s21_rec_valid_r <= '0;
      s21_sw_done_r <= 1'b0;
      s21_refused_r <= 1'b0;
      s21_occupancy_inc_r <= 1'b0;
      s21_occupancy_dec_r <= '0;
      overflow_seen_r <= 1'b0;
    end else begin
      s21_valid_r <= s20_valid_r;
      s21_rec_valid_r <= s20_valid_r ? i_rec_valid : '0;
      s21_sw_done_r <= s20_valid_r && i_sw_done;
      s21_refused_r <= s20_valid_r && i_refused;
      s21_occupancy_inc_r <= s20_valid_r && i_occupancy_inc;
      s21_occupancy_dec_r <= s20_valid_r ? i_occupancy_dec : '0;
      if (s20_valid_r && i_overflow) begin
        overflow_seen_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s20_hdr) begin
      s21_decision_r <= i_decision;
    end
    // The records load with every item, because the record valid of the commit stage arrives too
    // late to enable every record flop. The last records are held in a copy for the cycles after
    // an item without records.
    if (s20_valid_r) begin
      s21_rec_r <= i_rec;
      s21_rec_tuple_r <= i_rec_tuple;
    end
    if (|s21_rec_valid_r) begin
      rec_held_r <= s21_rec_r;
    end
    if (s20_valid_r && i_sw_done) begin
      s21_sw_resp_r <= i_sw_resp;
    end
    if (s20_valid_r && i_overflow) begin
      overflow_ms_r <= s20_ctx_r.ms;
    end
  end

  assign o_valid = s21_valid_r;
  assign o_decision = s21_decision_r;
  assign o_rec = (|s21_rec_valid_r) ? s21_rec_r : rec_held_r;
  assign o_rec_valid = s21_rec_valid_r;
  assign o_rec_tuple = s21_rec_tuple_r & s21_rec_valid_r;
  assign o_sw_done = s21_sw_done_r;
  assign o_sw_resp = s21_sw_resp_r;
  assign o_refused = s21_refused_r;
  assign o_occupancy_inc = s21_occupancy_inc_r;
  assign o_occupancy_dec = s21_occupancy_dec_r;

`ifndef SYNTHESIS
  // records and results
  a_records_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (s21_rec_valid_r & (s21_rec_valid_r + 1'b1)) == '0);
  a_sw_done_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s21_sw_done_r |-> $past(
      s20_valid_r && (s20_ctx_r.kind == ITEM_SW)
  ));
  a_occupancy_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s21_occupancy_inc_r |-> (s21_occupancy_dec_r <= 1));
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        s18_valid_r,
        s19_valid_r,
        s20_valid_r,
        s21_valid_r,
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
