module tb_syn_power
  import shm_syn_pkg::*;
#(
    localparam int LAST = VERDICT_LATENCY,
    localparam int STAGE_INFO = STAGE_CLASS + 2,
    localparam int STAGE_HALF = STAGE_ROUND0 + SHARED_ROUNDS / 2,
    localparam int STAGE_SHARED = STAGE_ROUND0 + SHARED_ROUNDS
) (
    input logic                                                i_clk,
    input logic                                                i_rst_n,
    input logic                                                i_init_done,
    // classification at s3
    input logic                                                i_s3_unprotected,
    // hash engine stage enables
    input logic       [     STAGE_HALF:STAGE_ROUND0]           i_first_stage_en,
    input logic       [   STAGE_SHARED:STAGE_ROUND0]           i_shared_stage_en,
    input logic       [STAGE_FLOW_HASH:STAGE_ROUND0]           i_flow_stage_en,
    input logic       [      STAGE_MAC:STAGE_ROUND0]           i_mac_stage_en,
    // side buffer and flow table ports
    input logic                                                i_side_wr,
    input logic                                                i_side_rd,
    input logic       [               SUBTABLES-1:0]           i_ram_rd,
    input logic       [               SUBTABLES-1:0]           i_ram_wr,
    input logic                                                i_s17_valid,
    input item_kind_e                                          i_s17_kind,
    input logic                                                i_s21_valid,
    input item_kind_e                                          i_s21_kind,
    // commit at s20
    input logic                                                i_commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the kind and the time decide
    input item_ctx_t                                           i_commit_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input row_e                                                i_commit_row_kind,
    input logic                                                i_cookie_ok,
    input logic                                                i_hit,
    input logic       [               SUBTABLES-1:0][WAYS-1:0] i_hit_ways,
    input flow_row_t  [               SUBTABLES-1:0]           i_row,
    input flow_row_t  [               SUBTABLES-1:0]           i_row_nxt,
    input logic       [               SUBTABLES-1:0]           i_write,
    input logic       [               TIMEOUT_W-1:0]           i_idle_ms,
    input logic       [               TIMEOUT_W-1:0]           i_close_ms
);

  function automatic logic [TIMEOUT_W-1:0] refresh_limit(logic [TIMEOUT_W-1:0] timeout);
    return timeout - (timeout >> 3);
  endfunction

  // unprotected headers from s3 to the verdict
  logic [  LAST:STAGE_INFO] unprotected;
  logic [LAST:STAGE_INFO+1] unprotected_r;

  assign unprotected = {unprotected_r, i_s3_unprotected};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unprotected_r <= '0;
    end else begin
      unprotected_r <= unprotected[LAST-1:STAGE_INFO];
    end
  end

  // commit figures of a header
  // a header that finds its flow may write only the way of that flow, and only to change its
  // phase, a fin flag or the stored value, or to refresh an expiry that has fallen below 7/8
  logic s20_hdr;
  logic quiet_row;
  logic failing_ack;
  logic needless_write;
  logic no_write_r;
  /* verilator lint_off UNUSEDSIGNAL */  // the fingerprint is the flow's own
  flow_entry_t hit_before;
  flow_entry_t hit_after;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MS_BITS-1:0] remaining;
  logic refresh_due;
  logic state_changed;

  assign s20_hdr = i_commit_valid && (i_commit_ctx.kind == ITEM_HDR);
  assign failing_ack = (i_commit_row_kind == ROW_IN_ACK) && !i_cookie_ok &&
      (!i_hit || (hit_before.phase == PHASE_OPENING));
  assign quiet_row = (i_commit_row_kind == ROW_IN_SYN) || failing_ack;

  always_comb begin
    hit_before = '0;
    hit_after  = '0;
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (i_hit_ways[t][w]) begin
          hit_before = i_row[t][w];
          hit_after  = i_row_nxt[t][w];
        end
      end
    end
    remaining = hit_before.expiry - i_commit_ctx.ms;
    case (hit_before.phase)
      PHASE_OPEN: refresh_due = remaining < MS_BITS'(refresh_limit(i_idle_ms));
      PHASE_CLOSING: refresh_due = remaining < MS_BITS'(refresh_limit(i_close_ms));
      default: refresh_due = 1'b0;
    endcase
    state_changed = (hit_after.valid != hit_before.valid) ||
        (hit_after.phase != hit_before.phase) || (hit_after.fin_in != hit_before.fin_in) ||
        (hit_after.fin_out != hit_before.fin_out) || (hit_after.value != hit_before.value);
  end

  assign needless_write = i_hit && (i_write != '0) && !state_changed &&
      !(refresh_due && (hit_after.expiry != hit_before.expiry));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      no_write_r <= 1'b0;
    end else begin
      no_write_r <= s20_hdr && (quiet_row || needless_write);
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // unprotected headers
  unprotected_no_hash_stage :
  assert property (((unprotected[STAGE_HALF:STAGE_ROUND0] & i_first_stage_en) == '0) &&
                   ((unprotected[STAGE_SHARED:STAGE_ROUND0] & i_shared_stage_en) == '0) &&
                   ((unprotected[STAGE_FLOW_HASH:STAGE_ROUND0] & i_flow_stage_en) == '0) &&
                   ((unprotected[STAGE_MAC:STAGE_ROUND0] & i_mac_stage_en) == '0));
  unprotected_no_side_buffer :
  assert property (!(unprotected[STAGE_INFO] && i_side_wr) &&
                   !(unprotected[STAGE_COMMIT] && i_side_rd));
  unprotected_no_table_read :
  assert property (unprotected[STAGE_READ] |-> i_ram_rd == '0);
  unprotected_no_table_write :
  assert property (unprotected[STAGE_WRITE] |-> i_ram_wr == '0);

  // syn, failing ack and tracked headers
  quiet_header_writes_nothing :
  assert property (no_write_r |-> i_ram_wr == '0);

  // idle table
  table_read_by_item :
  assert property ((i_ram_rd != '0) |-> i_s17_valid && (i_s17_kind != ITEM_INIT));
  table_write_by_item :
  assert property ((i_ram_wr != '0) |-> i_s21_valid && ((i_s21_kind != ITEM_INIT) || !i_init_done));
endmodule

bind shm_syn_top tb_syn_power u_power (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_init_done(init_done),
    .i_s3_unprotected (class_valid && (tag[STAGE_INFO].kind == ITEM_HDR) && (class_info.row == ROW_NONE)),
    .i_first_stage_en(u_sip.u_shared_first.valid),
    .i_shared_stage_en(u_sip.u_shared_second.valid),
    .i_flow_stage_en(u_sip.u_flow_branch.valid),
    .i_mac_stage_en(u_sip.u_mac_branch.valid),
    .i_side_wr(side_wr_en),
    .i_side_rd(side_rd_en),
    .i_ram_rd(u_flow.ram_rd_en),
    .i_ram_wr(u_flow.ram_wr_en),
    .i_s17_valid(valid_r[STAGE_READ]),
    .i_s17_kind(tag[STAGE_READ].kind),
    .i_s21_valid(valid_r[STAGE_WRITE]),
    .i_s21_kind(tag[STAGE_WRITE].kind),
    .i_commit_valid(u_flow.s20_valid_r),
    .i_commit_ctx(u_flow.s20_ctx_r),
    .i_commit_row_kind(u_flow.s20_info_r.row),
    .i_cookie_ok(u_flow.s20_cookie_ok),
    .i_hit(u_flow.u_commit.hit),
    .i_hit_ways(u_flow.u_commit.hit_ways),
    .i_row(u_flow.u_commit.row),
    .i_row_nxt(u_flow.row_nxt),
    .i_write(u_flow.write_nxt),
    .i_idle_ms(banks[tag[STAGE_COMMIT].bank].idle_ms),
    .i_close_ms(banks[tag[STAGE_COMMIT].bank].close_ms)
);
