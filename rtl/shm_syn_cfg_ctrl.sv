module shm_syn_cfg_ctrl
  import shm_syn_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    // accepted control writes
    input  logic                                                 i_write_commit,
    input  logic                                                 i_write_ctrl,
    input  logic                                                 i_write_sticky,
    input  logic                                                 i_write_op_cmd,
    /* verilator lint_off UNUSEDSIGNAL */  // the control and sticky bits are read
    input  logic      [     CFG_DATA_W-1:0]                      i_write_data,
    /* verilator lint_on UNUSEDSIGNAL */
    // shadow settings and op operands
    /* verilator lint_off UNUSEDSIGNAL */  // the advertised options take no part in the grace start
    input  services_t                                            i_shadow_services,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [          KEY_W-1:0]                      i_shadow_key,
    input  sw_cmd_t                                              i_op_next,
    // banks and commit
    /* verilator lint_off UNUSEDSIGNAL */
    input  services_t [      CFG_BANKS-1:0]                      i_bank_services,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [      CFG_BANKS-1:0][     SLOT_SEC_W-1:0] i_bank_slot_sec,
    input  logic      [      CFG_BANKS-1:0][SCAN_INTERVAL_W-1:0] i_bank_scan_interval,
    input  logic                                                 i_active_bank,
    input  logic                                                 i_commit_pending,
    input  logic      [      CFG_BANKS-1:0]                      i_bank_inflight,
    output logic                                                 o_apply_ok,
    output logic      [     SLOT_SEC_W-1:0]                      o_slot_sec,
    output logic      [SCAN_INTERVAL_W-1:0]                      o_scan_interval,
    output logic                                                 o_grace_start,
    // key and clear
    input  logic      [          OCC_W-1:0]                      i_occupancy,
    input  logic                                                 i_clear_running,
    output logic      [          KEY_W-1:0]                      o_key,
    output logic                                                 o_clear_req,
    output logic                                                 o_clear,
    // software ops
    output logic                                                 o_sw_pending,
    output sw_cmd_t                                              o_sw_cmd,
    input  logic                                                 i_sw_taken,
    input  logic                                                 i_sw_done,
    input  sw_resp_t                                             i_sw_resp,
    output logic                                                 o_op_busy,
    output logic                                                 o_op_done,
    output sw_resp_t                                             o_op_resp,
    // sticky flags
    input  logic      [     EVT_LOST_W-1:0]                      i_evt_lost,
    input  logic                                                 i_time_step,
    output logic      [       STICKY_W-1:0]                      o_sticky
);

  // banks and commit
  services_t                active_services;
  logic                     commit_apply;
  logic      [SERVICES-1:0] service_grace;
  logic                     grace_needed_r;

  // key and clear
  logic                     key_write;
  logic      [SERVICES-1:0] service_bypass;
  logic                     key_allowed;
  logic                     key_accept;
  logic      [   KEY_W-1:0] key_r;
  logic                     clear_req_r;

  // software ops
  sw_cmd_t                  sw_cmd_r;
  logic                     op_busy_r;
  logic                     op_busy_nxt;
  logic                     op_pending_r;
  logic                     op_pending_nxt;
  logic                     op_done_r;
  logic                     op_done_nxt;
  sw_resp_t                 op_resp_r;

  // sticky flags
  logic      [STICKY_W-1:0] sticky_r;
  logic      [STICKY_W-1:0] sticky_set;
  logic      [STICKY_W-1:0] sticky_clear;

  // active bank
  assign active_services = i_bank_services[i_active_bank];
  assign o_slot_sec = i_bank_slot_sec[i_active_bank];
  assign o_scan_interval = i_bank_scan_interval[i_active_bank];

  // both commit halves take this apply, so they always flip together
  assign o_apply_ok = !i_bank_inflight[!i_active_bank];
  assign commit_apply = i_commit_pending && o_apply_ok;

  // grace start
  always_comb begin
    for (int s = 0; s < SERVICES; s++) begin
      service_grace[s] = (i_shadow_services[s].mode == MODE_PROTECT) &&
          ((active_services[s].mode != MODE_PROTECT) ||
           (i_shadow_services[s].enable != active_services[s].enable) ||
           (i_shadow_services[s].ipv4 != active_services[s].ipv4) ||
           (i_shadow_services[s].prefix_len != active_services[s].prefix_len) ||
           (i_shadow_services[s].prefix != active_services[s].prefix) ||
           (i_shadow_services[s].port_lo != active_services[s].port_lo) ||
           (i_shadow_services[s].port_hi != active_services[s].port_hi));
    end
  end

  // the active bank cannot change while a commit is pending, so the compare is made at the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grace_needed_r <= 1'b0;
    end else if (i_write_commit) begin
      grace_needed_r <= |service_grace;
    end
  end

  assign o_grace_start = commit_apply && grace_needed_r;

  // key commit
  always_comb begin
    for (int s = 0; s < SERVICES; s++) begin
      service_bypass[s] = !active_services[s].enable || (active_services[s].mode == MODE_BYPASS);
    end
  end

  assign key_write = i_write_ctrl && i_write_data[1];
  assign key_allowed = (&service_bypass) && (i_occupancy == '0) && !i_commit_pending &&
      !i_bank_inflight[!i_active_bank] && !op_busy_r;
  assign key_accept = key_write && key_allowed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r <= '0;
    end else if (key_accept) begin
      key_r <= i_shadow_key;
    end
  end

  assign o_key = key_r;

  // clear request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_req_r <= 1'b0;
    end else begin
      clear_req_r <= i_write_ctrl && i_write_data[2];
    end
  end

  assign o_clear_req = clear_req_r;
  assign o_clear = i_clear_running || clear_req_r;

  // op command and handshake
  assign op_busy_nxt = (op_busy_r && !i_sw_done) || i_write_op_cmd;
  assign op_pending_nxt = (op_pending_r && !i_sw_taken) || i_write_op_cmd;
  assign op_done_nxt = !i_write_op_cmd && (op_done_r || i_sw_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_busy_r <= 1'b0;
      op_pending_r <= 1'b0;
      op_done_r <= 1'b0;
    end else begin
      op_busy_r <= op_busy_nxt;
      op_pending_r <= op_pending_nxt;
      op_done_r <= op_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_cmd_r <= '0;
    end else if (i_write_op_cmd) begin
      sw_cmd_r <= i_op_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_resp_r <= '0;
    end else if (i_sw_done) begin
      op_resp_r <= i_sw_resp;
    end
  end

  assign o_sw_pending = op_pending_r;
  assign o_sw_cmd = sw_cmd_r;
  assign o_op_busy = op_busy_r;
  assign o_op_done = op_done_r;
  assign o_op_resp = op_resp_r;

  // sticky flags
  assign sticky_set[STICKY_EVT_LOST] = (i_evt_lost != '0);
  assign sticky_set[STICKY_TIME_STEP] = i_time_step;
  assign sticky_set[STICKY_KEY_REFUSED] = key_write && !key_allowed;
  assign sticky_clear = i_write_sticky ? i_write_data[STICKY_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else begin
      sticky_r <= sticky_set | (sticky_r & ~sticky_clear);
    end
  end

  assign o_sticky = sticky_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // key
  a_key_fixed :
  assert property (!key_accept |=> $stable(o_key));
  a_key_empty_table :
  assert property (key_accept |-> (i_occupancy == '0) && !i_bank_inflight[!i_active_bank]);

  // software ops, one outstanding
  a_op_one_outstanding :
  assert property (i_write_op_cmd |-> !op_busy_r);
  a_sw_cmd_stable :
  assert property (op_busy_r |=> !op_busy_r || $stable(o_sw_cmd));
  a_pending_inside_busy :
  assert property (o_sw_pending |-> op_busy_r);
  a_taken_when_pending :
  assert property (i_sw_taken |-> o_sw_pending);
  a_done_after_taken :
  assert property (i_sw_done |-> op_busy_r && !o_sw_pending);
  a_sw_op_valid :
  assert property (op_busy_r |-> (o_sw_cmd.op != OP_NONE) && (o_sw_cmd.op <= OP_READ));
`endif

endmodule
