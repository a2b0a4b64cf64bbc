/* verilator lint_off DECLFILENAME */  // the cover modules of every proxy unit share this file

module shm_syn_cover_decide
  import shm_syn_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_hdr,
    input logic    i_spoofed,
    input row_e    i_row,
    input column_e i_column,
    input logic    i_rst_closing,
    input action_e i_action,
    input reason_e i_reason
);
  // headers that reach the state table, by column, with closing split by how it was reached
  logic in_table;
  logic none;
  logic opening;
  logic open;
  logic passthru;
  logic closing_fin;
  logic closing_rst;

  assign in_table = i_hdr && !i_spoofed && (i_row != ROW_NONE);
  assign none = in_table && (i_column == COL_NO_ENTRY);
  assign opening = in_table && (i_column == COL_OPENING);
  assign open = in_table && (i_column == COL_OPEN);
  assign passthru = in_table && (i_column == COL_PASSTHRU);
  assign closing_fin = in_table && (i_column == COL_CLOSING) && !i_rst_closing;
  assign closing_rst = in_table && (i_column == COL_CLOSING) && i_rst_closing;

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // inbound syn
  c_cell_in_syn_none :
  cover property (none && (i_row == ROW_IN_SYN));
  c_cell_in_syn_opening :
  cover property (opening && (i_row == ROW_IN_SYN));
  c_cell_in_syn_open :
  cover property (open && (i_row == ROW_IN_SYN));
  c_cell_in_syn_passthru :
  cover property (passthru && (i_row == ROW_IN_SYN));
  c_cell_in_syn_closing_fin :
  cover property (closing_fin && (i_row == ROW_IN_SYN));
  c_cell_in_syn_closing_rst :
  cover property (closing_rst && (i_row == ROW_IN_SYN));

  // inbound ack-bearing
  c_cell_in_ack_none :
  cover property (none && (i_row == ROW_IN_ACK));
  c_cell_in_ack_opening :
  cover property (opening && (i_row == ROW_IN_ACK));
  c_cell_in_ack_open :
  cover property (open && (i_row == ROW_IN_ACK));
  c_cell_in_ack_passthru :
  cover property (passthru && (i_row == ROW_IN_ACK));
  c_cell_in_ack_closing_fin :
  cover property (closing_fin && (i_row == ROW_IN_ACK));
  c_cell_in_ack_closing_rst :
  cover property (closing_rst && (i_row == ROW_IN_ACK));

  // inbound rst
  c_cell_in_rst_none :
  cover property (none && (i_row == ROW_IN_RST));
  c_cell_in_rst_opening :
  cover property (opening && (i_row == ROW_IN_RST));
  c_cell_in_rst_open :
  cover property (open && (i_row == ROW_IN_RST));
  c_cell_in_rst_passthru :
  cover property (passthru && (i_row == ROW_IN_RST));
  c_cell_in_rst_closing_fin :
  cover property (closing_fin && (i_row == ROW_IN_RST));
  c_cell_in_rst_closing_rst :
  cover property (closing_rst && (i_row == ROW_IN_RST));

  // inbound, other flags
  c_cell_in_other_none :
  cover property (none && (i_row == ROW_IN_OTHER));
  c_cell_in_other_opening :
  cover property (opening && (i_row == ROW_IN_OTHER));
  c_cell_in_other_open :
  cover property (open && (i_row == ROW_IN_OTHER));
  c_cell_in_other_passthru :
  cover property (passthru && (i_row == ROW_IN_OTHER));
  c_cell_in_other_closing_fin :
  cover property (closing_fin && (i_row == ROW_IN_OTHER));
  c_cell_in_other_closing_rst :
  cover property (closing_rst && (i_row == ROW_IN_OTHER));

  // outbound syn-ack
  c_cell_out_synack_none :
  cover property (none && (i_row == ROW_OUT_SYNACK));
  c_cell_out_synack_opening :
  cover property (opening && (i_row == ROW_OUT_SYNACK));
  c_cell_out_synack_open :
  cover property (open && (i_row == ROW_OUT_SYNACK));
  c_cell_out_synack_passthru :
  cover property (passthru && (i_row == ROW_OUT_SYNACK));
  c_cell_out_synack_closing_fin :
  cover property (closing_fin && (i_row == ROW_OUT_SYNACK));
  c_cell_out_synack_closing_rst :
  cover property (closing_rst && (i_row == ROW_OUT_SYNACK));

  // outbound rst
  c_cell_out_rst_none :
  cover property (none && (i_row == ROW_OUT_RST));
  c_cell_out_rst_opening :
  cover property (opening && (i_row == ROW_OUT_RST));
  c_cell_out_rst_open :
  cover property (open && (i_row == ROW_OUT_RST));
  c_cell_out_rst_passthru :
  cover property (passthru && (i_row == ROW_OUT_RST));
  c_cell_out_rst_closing_fin :
  cover property (closing_fin && (i_row == ROW_OUT_RST));
  c_cell_out_rst_closing_rst :
  cover property (closing_rst && (i_row == ROW_OUT_RST));

  // outbound, other flags
  c_cell_out_other_none :
  cover property (none && (i_row == ROW_OUT_OTHER));
  c_cell_out_other_opening :
  cover property (opening && (i_row == ROW_OUT_OTHER));
  c_cell_out_other_open :
  cover property (open && (i_row == ROW_OUT_OTHER));
  c_cell_out_other_passthru :
  cover property (passthru && (i_row == ROW_OUT_OTHER));
  c_cell_out_other_closing_fin :
  cover property (closing_fin && (i_row == ROW_OUT_OTHER));
  c_cell_out_other_closing_rst :
  cover property (closing_rst && (i_row == ROW_OUT_OTHER));

  // actions
  c_act_pass :
  cover property (i_hdr && (i_action == ACT_PASS));
  c_act_drop :
  cover property (i_hdr && (i_action == ACT_DROP));
  c_act_synack :
  cover property (i_hdr && (i_action == ACT_SYNACK));
  c_act_open :
  cover property (i_hdr && (i_action == ACT_OPEN));
  c_act_establish :
  cover property (i_hdr && (i_action == ACT_ESTABLISH));
  c_act_forward :
  cover property (i_hdr && (i_action == ACT_FORWARD));
  c_act_reset :
  cover property (i_hdr && (i_action == ACT_RESET));

  // reasons
  c_rsn_unprotected :
  cover property (i_hdr && (i_reason == RSN_UNPROTECTED));
  c_rsn_spoofed :
  cover property (i_hdr && (i_reason == RSN_SPOOFED));
  c_rsn_untracked :
  cover property (i_hdr && (i_reason == RSN_UNTRACKED));
  c_rsn_cookie_sent :
  cover property (i_hdr && (i_reason == RSN_COOKIE_SENT));
  c_rsn_cookie_valid :
  cover property (i_hdr && (i_reason == RSN_COOKIE_VALID));
  c_rsn_table_full :
  cover property (i_hdr && (i_reason == RSN_TABLE_FULL));
  c_rsn_bad_cookie :
  cover property (i_hdr && (i_reason == RSN_BAD_COOKIE));
  c_rsn_grace_pass :
  cover property (i_hdr && (i_reason == RSN_GRACE_PASS));
  c_rsn_no_flow :
  cover property (i_hdr && (i_reason == RSN_NO_FLOW));
  c_rsn_invalid :
  cover property (i_hdr && (i_reason == RSN_INVALID));
  c_rsn_opening :
  cover property (i_hdr && (i_reason == RSN_OPENING));
  c_rsn_open_again :
  cover property (i_hdr && (i_reason == RSN_OPEN_AGAIN));
  c_rsn_syn_opening :
  cover property (i_hdr && (i_reason == RSN_SYN_OPENING));
  c_rsn_client_reset :
  cover property (i_hdr && (i_reason == RSN_CLIENT_RESET));
  c_rsn_established :
  cover property (i_hdr && (i_reason == RSN_ESTABLISHED));
  c_rsn_establish_again :
  cover property (i_hdr && (i_reason == RSN_ESTABLISH_AGAIN));
  c_rsn_server_reset :
  cover property (i_hdr && (i_reason == RSN_SERVER_RESET));
  c_rsn_learned :
  cover property (i_hdr && (i_reason == RSN_LEARNED));
  c_rsn_learn_full :
  cover property (i_hdr && (i_reason == RSN_LEARN_FULL));
  c_rsn_tracked :
  cover property (i_hdr && (i_reason == RSN_TRACKED));
  c_rsn_syn_tracked :
  cover property (i_hdr && (i_reason == RSN_SYN_TRACKED));
  c_rsn_reused :
  cover property (i_hdr && (i_reason == RSN_REUSED));
  c_rsn_syn_closing :
  cover property (i_hdr && (i_reason == RSN_SYN_CLOSING));
endmodule

module shm_syn_cover_commit
  import shm_syn_pkg::*;
#(
    localparam type cell_mask_t = logic [SUBTABLES-1:0][WAYS-1:0]
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_hdr,
    input logic       i_sw,
    input sw_op_e     i_sw_op,
    input logic       i_insert,
    input logic       i_reuse,
    input logic       i_refused,
    input logic       i_overflow,
    input logic       i_learned,
    input logic       i_own_expired,
    input cell_mask_t i_own_expired_ways,
    input cell_mask_t i_choice_ways,
    input cell_mask_t i_valid,
    input logic       i_hit
);
  // an insert that does not reuse its own expired way takes a free way before an expired one
  logic [SUBTABLES-1:0] own;
  logic [SUBTABLES-1:0] free;
  logic [SUBTABLES-1:0] replace;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      own[t] = i_insert && i_own_expired && (|i_own_expired_ways[t]);
      free[t] = i_insert && !i_own_expired && (|(i_choice_ways[t] & ~i_valid[t]));
      replace[t] = i_insert && !i_own_expired && (|(i_choice_ways[t] & i_valid[t]));
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // insert choice by sub-table
  c_insert_free_sub0 :
  cover property (free[0]);
  c_insert_free_sub1 :
  cover property (free[1]);
  c_insert_free_sub2 :
  cover property (free[2]);
  c_insert_free_sub3 :
  cover property (free[3]);
  c_insert_replace_sub0 :
  cover property (replace[0]);
  c_insert_replace_sub1 :
  cover property (replace[1]);
  c_insert_replace_sub2 :
  cover property (replace[2]);
  c_insert_replace_sub3 :
  cover property (replace[3]);
  c_insert_own_expired_sub0 :
  cover property (own[0]);
  c_insert_own_expired_sub1 :
  cover property (own[1]);
  c_insert_own_expired_sub2 :
  cover property (own[2]);
  c_insert_own_expired_sub3 :
  cover property (own[3]);

  // reuse and refusals
  c_reuse_closing :
  cover property (i_reuse);
  c_refused_record :
  cover property (i_hdr && i_refused && !i_learned && i_overflow);
  c_refused_quiet :
  cover property (i_hdr && i_refused && !i_learned && !i_overflow);
  c_refused_learned :
  cover property (i_hdr && i_refused && i_learned);
  c_refused_software :
  cover property (i_sw && i_refused);

  // software ops
  c_sw_insert_new :
  cover property (i_sw && (i_sw_op == OP_INSERT) && i_insert);
  c_sw_insert_update :
  cover property (i_sw && (i_sw_op == OP_INSERT) && i_hit);
  c_sw_delete_found :
  cover property (i_sw && (i_sw_op == OP_DELETE) && i_hit);
  c_sw_delete_missing :
  cover property (i_sw && (i_sw_op == OP_DELETE) && !i_hit);
  c_sw_read_found :
  cover property (i_sw && (i_sw_op == OP_READ) && i_hit);
  c_sw_read_missing :
  cover property (i_sw && (i_sw_op == OP_READ) && !i_hit);
endmodule

module shm_syn_cover_flow
  import shm_syn_pkg::*;
#(
    localparam type sets_t = logic [SUBTABLES-1:0][SET_W-1:0]
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [SUBTABLES-1:0] i_s18_reads,
    input logic [SUBTABLES-1:0] i_s19_reads,
    input sets_t                i_s18_set,
    input sets_t                i_s19_set,
    input logic [SUBTABLES-1:0] i_s21_wr,
    input sets_t                i_s21_set,
    input logic [SUBTABLES-1:0] i_s22_wr,
    input sets_t                i_s22_set,
    input logic [SUBTABLES-1:0] i_s20_forward,
    input logic                 i_s20_hit_ahead
);
  // the youngest write to the set wins, so the item four ahead counts only without the one three ahead
  logic [SUBTABLES-1:0] ahead2;
  logic [SUBTABLES-1:0] ahead3;
  logic [SUBTABLES-1:0] ahead4;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      ahead2[t] = i_s19_reads[t] && i_s21_wr[t] && (i_s21_set[t] == i_s19_set[t]);
      ahead3[t] = i_s18_reads[t] && i_s21_wr[t] && (i_s21_set[t] == i_s18_set[t]);
      ahead4[t] = i_s18_reads[t] && i_s22_wr[t] && (i_s22_set[t] == i_s18_set[t]) && !ahead3[t];
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // rows taken from the writes of the items one to four ahead
  c_fwd_ahead1 :
  cover property (|i_s20_forward);
  c_fwd_ahead1_hit :
  cover property (i_s20_hit_ahead);
  c_fwd_ahead2 :
  cover property (|ahead2);
  c_fwd_ahead3 :
  cover property (|ahead3);
  c_fwd_ahead4 :
  cover property (|ahead4);
endmodule

module shm_syn_cover
  import shm_syn_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic    [RECS_PER_ITEM-1:0]         i_rec_valid,
    input record_t [RECS_PER_ITEM-1:0]         i_rec,
    input logic    [   EVT_LOST_W-1:0]         i_lost,
    input logic                                i_verdict_stall,
    input logic                                i_hold,
    input logic                                i_desc_valid
);
  logic [REL_CAUSES-1:0] release_cause;

  always_comb begin
    release_cause = '0;
    for (int r = 0; r < RECS_PER_ITEM; r++) begin
      if (i_rec_valid[r] && (i_rec[r].kind == REC_RELEASE) && (i_rec[r].cause < 4'(REL_CAUSES))) begin
        release_cause[i_rec[r].cause] = 1'b1;
      end
    end
  end

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // release records by cause
  c_release_idle :
  cover property (release_cause[CAUSE_REL_IDLE]);
  c_release_handshake :
  cover property (release_cause[CAUSE_REL_HANDSHAKE]);
  c_release_closed :
  cover property (release_cause[CAUSE_REL_CLOSED]);
  c_release_client_reset :
  cover property (release_cause[CAUSE_REL_CLIENT_RESET]);
  c_release_server_reset :
  cover property (release_cause[CAUSE_REL_SERVER_RESET]);
  c_release_reuse :
  cover property (release_cause[CAUSE_REL_REUSE]);
  c_release_replace :
  cover property (release_cause[CAUSE_REL_REPLACE]);
  c_release_software :
  cover property (release_cause[CAUSE_REL_SOFTWARE]);
  c_release_clear :
  cover property (release_cause[CAUSE_REL_CLEAR]);

  // events and verdict flow
  c_event_loss :
  cover property (i_lost != '0);
  c_verdict_stall :
  cover property (i_verdict_stall);
  c_input_held :
  cover property (i_hold && i_desc_valid);
endmodule

module shm_syn_cover_age (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_slot_advance,
    input logic i_length_change,
    input logic i_pass_start,
    input logic i_clear_pending,
    input logic i_scan_wait,
    input logic i_time_step,
    input logic i_grace_start,
    input logic i_grace_end
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // slots, grace and time
  c_slot_advance :
  cover property (i_slot_advance);
  c_slot_length_change :
  cover property (i_slot_advance && i_length_change);
  c_grace_start :
  cover property (i_grace_start);
  c_grace_end :
  cover property (i_grace_end);
  c_time_step :
  cover property (i_time_step);

  // scanner
  c_clear_pass_start :
  cover property (i_pass_start && i_clear_pending);
  c_scan_wait :
  cover property (i_scan_wait);
endmodule

module shm_syn_cover_cfg (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_commit_pending,
    input logic i_commit_apply,
    input logic i_key_write,
    input logic i_key_allowed
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // commit and key
  c_commit_waits :
  cover property (i_commit_pending && !i_commit_apply);
  c_key_accepted :
  cover property (i_key_write && i_key_allowed);
  c_key_refused :
  cover property (i_key_write && !i_key_allowed);
endmodule

module shm_syn_cover_regs (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_commit_refused
);
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // a commit written while the last one waits for its bank is refused
  c_commit_refused :
  cover property (i_commit_refused);
endmodule

bind shm_syn_flow shm_syn_cover_decide u_cover_decide (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_hdr        (u_commit.u_decide.i_hdr),
    .i_spoofed    (u_commit.u_decide.i_info.spoofed),
    .i_row        (u_commit.u_decide.i_info.row),
    .i_column     (u_commit.u_decide.column),
    .i_rst_closing(u_commit.u_decide.rst_closing),
    .i_action     (u_commit.u_decide.action),
    .i_reason     (u_commit.u_decide.reason)
);

bind shm_syn_flow shm_syn_cover_commit u_cover_commit (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_hdr             (u_commit.is_hdr),
    .i_sw              (u_commit.is_sw),
    .i_sw_op           (u_commit.i_info.sw_op),
    .i_insert          (u_commit.insert),
    .i_reuse           (u_commit.reuse),
    .i_refused         (u_commit.refused),
    .i_overflow        (u_commit.overflow),
    .i_learned         (u_commit.entry_nxt.learned),
    .i_own_expired     (u_commit.own_expired),
    .i_own_expired_ways(u_commit.own_expired_ways),
    .i_choice_ways     (u_commit.choice_ways),
    .i_valid           (u_commit.valid),
    .i_hit             (u_commit.hit)
);

// the stage registers of the four sub-tables, highest first
bind shm_syn_flow shm_syn_cover_flow u_cover_flow (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_s18_reads    ({g_subtable[3].u_table.s18_reads_r, g_subtable[2].u_table.s18_reads_r,
                     g_subtable[1].u_table.s18_reads_r, g_subtable[0].u_table.s18_reads_r}),
    .i_s19_reads    (s19_reads_r),
    .i_s18_set      ({g_subtable[3].u_table.s18_set_r, g_subtable[2].u_table.s18_set_r,
                     g_subtable[1].u_table.s18_set_r, g_subtable[0].u_table.s18_set_r}),
    .i_s19_set      ({g_subtable[3].u_table.s19_set_r, g_subtable[2].u_table.s19_set_r,
                     g_subtable[1].u_table.s19_set_r, g_subtable[0].u_table.s19_set_r}),
    .i_s21_wr       ({g_subtable[3].u_table.s21_wr_r, g_subtable[2].u_table.s21_wr_r,
                     g_subtable[1].u_table.s21_wr_r, g_subtable[0].u_table.s21_wr_r}),
    .i_s21_set      (s21_set_r),
    .i_s22_wr       ({g_subtable[3].u_table.s22_wr_r, g_subtable[2].u_table.s22_wr_r,
                     g_subtable[1].u_table.s22_wr_r, g_subtable[0].u_table.s22_wr_r}),
    .i_s22_set      ({g_subtable[3].u_table.s22_set_r, g_subtable[2].u_table.s22_set_r,
                     g_subtable[1].u_table.s22_set_r, g_subtable[0].u_table.s22_set_r}),
    .i_s20_forward  (s20_forward),
    .i_s20_hit_ahead(u_commit.hit_ahead)
);

bind shm_syn_top shm_syn_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rec_valid    (flow_rec_valid),
    .i_rec          (flow_rec),
    .i_lost         (evt_lost),
    .i_verdict_stall(o_m_axis_verdict_tvalid && !i_m_axis_verdict_tready),
    .i_hold         (u_verdict.hold_r),
    .i_desc_valid   (i_s_axis_desc_tvalid)
);

bind shm_syn_age shm_syn_cover_age u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_slot_advance (slot_advance),
    .i_length_change(slot_len_set != slot_len_r),
    .i_pass_start   (pass_start),
    .i_clear_pending(clear_pending_r),
    .i_scan_wait    (o_scan_wait),
    .i_time_step    (time_step),
    .i_grace_start  (i_grace_start),
    .i_grace_end    (ms_tick && (grace_left_r == TIMEOUT_W'(1)))
);

bind shm_syn_cfg_ctrl shm_syn_cover_cfg u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_commit_pending(i_commit_pending),
    .i_commit_apply  (commit_apply),
    .i_key_write     (key_write),
    .i_key_allowed   (key_allowed)
);

bind shm_syn_cfg_regs shm_syn_cover_regs u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_commit_refused(i_write_req && (write_address.target == REG_CTRL) && write_error)
);
