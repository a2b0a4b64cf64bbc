module shm_syn_phase_props
  import shm_syn_pkg::*;
#(
    parameter  logic [4:0] CHECKS   = 5'b11111,
    localparam int         LAST     = VERDICT_LATENCY,
    localparam int         FIFO_PW  = $clog2(VFIFO_DEPTH),
    localparam int         FIFO_CW  = $clog2(VFIFO_DEPTH + 1),
    localparam int         OWED_W   = 8,
    localparam int         BANK_USE = STAGE_WRITE,
    localparam int         TAG_W    = $bits(item_kind_e) + SEQ_W + 1 + SIDE_W
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    // input and verdict ports
    input logic                                 i_hdr_accept,
    input logic                                 i_item_valid,
    input logic                                 i_init_done,
    input logic                                 i_init_settled,
    input logic                                 i_verdict_valid,
    input logic                                 i_verdict_ready,
    input logic       [    SEQ_W-1:0]           i_verdict_seq,
    // pipeline and verdict fifo
    input logic       [    SEQ_W-1:0]           i_seq_next,
    input logic       [       LAST:1]           i_stage_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the side buffer index is not checked
    input logic       [    TAG_W-1:0]           i_tag           [     1:LAST],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 i_out_valid,
    input logic       [    SEQ_W-1:0]           i_s22_seq,
    input logic       [    SEQ_W-1:0]           i_s23_seq,
    input logic                                 i_fifo_push,
    input logic                                 i_fifo_pop,
    input logic       [  FIFO_CW-1:0]           i_fifo_count,
    input logic       [  FIFO_PW-1:0]           i_fifo_rd_ptr,
    input logic       [  FIFO_PW-1:0]           i_fifo_wr_ptr,
    /* verilator lint_off UNUSEDSIGNAL */  // only the sequence number of a queued verdict is checked
    input logic       [VERDICT_W-1:0]           i_fifo_mem      [VFIFO_DEPTH],
    /* verilator lint_on UNUSEDSIGNAL */
    // settings
    input logic                                 i_bank,
    input cfg_bank_t  [CFG_BANKS-1:0]           i_banks,
    input logic                                 i_bank_apply,
    input logic       [          2:0]           i_commit_low,
    input logic       [          2:0]           i_commit_high,
    input logic                                 i_grace_start,
    input logic       [    KEY_W-1:0]           i_key,
    input logic       [    OCC_W-1:0]           i_occupancy,
    // mac at s19
    input logic                                 i_s19_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // each check reads a few fields of the item
    input item_info_t                           i_s19_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 i_s19_parity,
    input logic       [ MAC_BITS-1:0]           i_mac,
    // commit at s20
    input logic                                 i_commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input item_ctx_t                            i_commit_ctx,
    input item_info_t                           i_commit_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input flow_row_t  [SUBTABLES-1:0]           i_commit_row,
    input logic       [SUBTABLES-1:0][WAYS-1:0] i_commit_match,
    input logic       [SUBTABLES-1:0][WAYS-1:0] i_commit_hit,
    input logic       [SUBTABLES-1:0]           i_commit_write,
    input flow_row_t  [SUBTABLES-1:0]           i_commit_row_nxt,
    input logic                                 i_cookie_ok,
    input logic       [         31:0]           i_syn_cookie,
    // verdict fields at s21
    input logic                                 i_decision_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the editor fields are not part of the cookie decision
    input decision_t                            i_decision
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam bit ORDER_ON = CHECKS[0];
  localparam bit COMMIT_ON = CHECKS[1];
  localparam bit PHASE_ON = CHECKS[2];
  localparam bit COOKIE_ON = CHECKS[3];
  localparam bit REASON_ON = CHECKS[4];

  /* verilator lint_off UNUSEDSIGNAL */  // only the service modes decide
  function automatic logic all_bypass(cfg_bank_t bank);
    logic bypass;
    bypass = 1'b1;
    for (int s = 0; s < SERVICES; s++) begin
      bypass &= !bank.service[s].enable || (bank.service[s].mode == MODE_BYPASS);
    end
    return bypass;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage tags, kind above sequence number above bank above side buffer index
  logic [LAST:1] stage_hdr;
  logic [LAST:1] stage_bank;
  logic [LAST:1][SEQ_W-1:0] stage_seq;
  logic [VFIFO_DEPTH-1:0][SEQ_W-1:0] fifo_seq;

  always_comb begin
    for (int k = 1; k <= LAST; k++) begin
      stage_hdr[k]  = item_kind_e'(i_tag[k][TAG_W-1-:$bits(item_kind_e)]) == ITEM_HDR;
      stage_seq[k]  = i_tag[k][SIDE_W+1+:SEQ_W];
      stage_bank[k] = i_tag[k][SIDE_W];
    end
    for (int i = 0; i < VFIFO_DEPTH; i++) begin
      fifo_seq[i] = i_fifo_mem[i][VERDICT_W-1-:SEQ_W];
    end
  end

  logic started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
    end
  end

  // accepted headers and items, one stage a cycle
  // the pipeline never stalls, so plain shift registers follow every item
  logic [LAST:1] accepted_r;
  logic [LAST:1] item_r;
  logic [LAST:1] item_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      item_r <= '0;
    end else begin
      accepted_r <= {accepted_r[LAST-1:1], i_hdr_accept};
      item_r <= {item_r[LAST-1:1], i_item_valid};
    end
    item_bank_r <= {item_bank_r[LAST-1:1], i_bank};
  end

  // verdicts owed and sent, and the header count of every stage
  // the count that a stage holds is the number of headers accepted before the item in it, so
  // neighbouring stages differ by one where the older one holds a header
  logic [ SEQ_W-1:0] sent_seq_r;
  logic [OWED_W-1:0] owed_r;
  logic [ SEQ_W-1:0] accept_count_r;
  logic [LAST:1][SEQ_W-1:0] stage_count_r;
  logic              verdict_take;

  assign verdict_take = i_verdict_valid && i_verdict_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_seq_r <= '0;
      owed_r <= '0;
      accept_count_r <= '0;
      for (int k = 1; k <= LAST; k++) begin
        stage_count_r[k] <= '0;
      end
    end else begin
      sent_seq_r <= sent_seq_r + SEQ_W'(verdict_take);
      owed_r <= owed_r + OWED_W'(i_hdr_accept) - OWED_W'(verdict_take);
      accept_count_r <= accept_count_r + SEQ_W'(i_hdr_accept);
      stage_count_r[1] <= accept_count_r;
      for (int k = 2; k <= LAST; k++) begin
        stage_count_r[k] <= stage_count_r[k-1];
      end
    end
  end

  // order figures of the pipeline and the fifo
  logic [OWED_W-1:0] owed_count;
  logic [LAST:1] count_step_ok;
  logic [LAST:1] stage_seq_ok;
  logic [VFIFO_DEPTH-1:0] fifo_seq_ok;

  always_comb begin
    owed_count = OWED_W'(i_fifo_count);
    for (int k = 1; k <= LAST; k++) begin
      owed_count += OWED_W'(accepted_r[k]);
      count_step_ok[k] = ((k == 1) ? accept_count_r : stage_count_r[k-1]) ==
          stage_count_r[k] + SEQ_W'(accepted_r[k]);
      stage_seq_ok[k] = !(i_stage_valid[k] && stage_hdr[k]) || (stage_seq[k] == stage_count_r[k]);
    end
    for (int i = 0; i < VFIFO_DEPTH; i++) begin
      logic [FIFO_PW-1:0] place;
      place = FIFO_PW'(i) - i_fifo_rd_ptr;
      fifo_seq_ok[i] = (FIFO_CW'(place) >= i_fifo_count) || (fifo_seq[i] == sent_seq_r + SEQ_W'(place));
    end
  end

  // banks in use
  // a bank is in use while it is active or an item that took it at s0 is in the stages that
  // read settings, so its contents must hold from one cycle to the next
  logic [CFG_BANKS-1:0] in_use;
  logic [CFG_BANKS-1:0] in_use_r;
  logic bank_r;
  cfg_bank_t [CFG_BANKS-1:0] banks_r;
  logic [KEY_W-1:0] key_r;
  logic key_quiet;
  logic key_quiet_r;
  logic [CFG_BANKS-1:0] bank_held;
  logic [LAST:1] stage_bank_ok;

  always_comb begin
    in_use = '0;
    in_use[i_bank] = 1'b1;
    for (int k = 1; k <= BANK_USE; k++) begin
      if (item_r[k]) begin
        in_use[item_bank_r[k]] = 1'b1;
      end
    end
    key_quiet = i_occupancy == '0;
    for (int b = 0; b < CFG_BANKS; b++) begin
      key_quiet &= !in_use[b] || all_bypass(i_banks[b]);
      bank_held[b] = !in_use_r[b] || (i_banks[b] == banks_r[b]);
    end
    for (int k = 1; k <= LAST; k++) begin
      stage_bank_ok[k] = !i_stage_valid[k] || (stage_bank[k] == item_bank_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    in_use_r <= in_use;
    bank_r <= i_bank;
    banks_r <= i_banks;
    key_r <= i_key;
    key_quiet_r <= key_quiet;
  end

  // reference cookie from the mac at s19
  logic [MAC_BITS-1:0] s19_mac;
  logic s20_ref_ok_r;
  logic [31:0] s20_ref_cookie_r;
  logic s21_ref_ok_r;
  logic [31:0] s21_ref_cookie_r;
  logic s21_hdr_r;
  row_e s21_row_r;
  mode_e s21_mode_r;
  logic s21_mac_r;
  logic s20_hdr;

  assign s19_mac = i_mac;
  assign s20_hdr = i_commit_valid && (i_commit_ctx.kind == ITEM_HDR);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s21_hdr_r <= 1'b0;
    end else begin
      s21_hdr_r <= s20_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    s20_ref_ok_r <= i_s19_valid && i_s19_info.mac_needed &&
        (i_s19_info.cookie_rx[MAC_BITS-1:0] == s19_mac);
    s20_ref_cookie_r <= {i_s19_parity, i_s19_info.syn_options, s19_mac};
    s21_ref_ok_r <= s20_ref_ok_r;
    s21_ref_cookie_r <= s20_ref_cookie_r;
    s21_row_r <= i_commit_info.row;
    s21_mode_r <= i_commit_info.mode;
    s21_mac_r <= i_commit_info.mac_needed;
  end

  // entry changes at the commit stage
  // a way enters a phase when a write leaves it in that phase and it did not hold the item's
  // live flow in that phase and kind before. the hit figures are the commit stage's own, which
  // the forwarding proofs tie to the sequential table.
  logic s20_sw_insert;
  logic s20_out_row;
  logic open_ok;
  logic opening_ok;
  logic learned_ok;
  logic one_match;

  assign s20_sw_insert = i_commit_valid && (i_commit_ctx.kind == ITEM_SW) &&
      (i_commit_info.sw_op == OP_INSERT);
  assign s20_out_row = i_commit_info.row inside {ROW_OUT_SYNACK, ROW_OUT_RST, ROW_OUT_OTHER};
  assign one_match = !i_commit_valid || ($countones(i_commit_match) <= 1);

  always_comb begin
    open_ok = 1'b1;
    opening_ok = 1'b1;
    learned_ok = 1'b1;
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        flow_entry_t prior;
        flow_entry_t written;
        logic changed;
        logic kept;
        logic from_opening;
        logic from_rst_closing;
        prior = i_commit_row[t][w];
        written = i_commit_row_nxt[t][w];
        changed = i_commit_valid && i_commit_write[t] && written.valid && (written != prior);
        kept = i_commit_hit[t][w] && (prior.learned == written.learned);
        from_opening = kept && (prior.phase == PHASE_OPENING);
        from_rst_closing = kept && (prior.phase == PHASE_CLOSING) &&
            !(prior.fin_in && prior.fin_out);
        if (changed && !written.learned && (written.phase == PHASE_OPEN) &&
            !(kept && (prior.phase == PHASE_OPEN))) begin
          open_ok &= s20_sw_insert ||
              (s20_hdr && from_opening && (i_commit_info.row == ROW_OUT_SYNACK)) ||
              (s20_hdr && from_rst_closing &&
               !(i_commit_info.row inside {ROW_IN_RST, ROW_OUT_RST, ROW_IN_SYN}));
        end
        if (changed && (written.phase == PHASE_OPENING)) begin
          opening_ok &= s20_hdr && (i_commit_info.row == ROW_IN_ACK) &&
              (i_commit_info.mode == MODE_PROTECT) && s20_ref_ok_r;
        end
        if (changed && written.learned && !(kept && prior.learned)) begin
          learned_ok &= s20_sw_insert || (s20_hdr && s20_out_row);
        end
      end
    end
  end

  // cookie reasons
  logic cookie_reason;
  logic cookie_column;

  assign cookie_reason = i_decision.reason inside {RSN_COOKIE_VALID, RSN_TABLE_FULL, RSN_REUSED,
                                                   RSN_OPEN_AGAIN};
  assign cookie_column = i_decision.column inside {COL_NO_ENTRY, COL_OPENING, COL_CLOSING};

  // init sweep over once the input opens, so no init op meets a header at s0
  p_init_settled :
  assert property (@(posedge i_clk) !(i_rst_n && i_init_done) || i_init_settled);

  // one verdict per header, in order
  if (ORDER_ON) begin : g_order
    p_verdict_due :
    assert property (@(posedge i_clk) !i_rst_n || (i_out_valid == accepted_r[LAST]));
    p_verdict_room :
    assert property (@(posedge i_clk)
      !i_rst_n || !i_fifo_push || i_fifo_pop || (i_fifo_count < FIFO_CW'(VFIFO_DEPTH)));
    p_verdict_seq :
    assert property (@(posedge i_clk) !(i_rst_n && i_verdict_valid) || (i_verdict_seq == sent_seq_r));
    p_verdict_owed :
    assert property (@(posedge i_clk) !(i_rst_n && i_verdict_valid) || (owed_r != '0));

    // owed headers sit in the pipeline or the fifo, numbered in order
    p_owed_count :
    assert property (@(posedge i_clk) !i_rst_n || (owed_r == owed_count));
    p_owed_room :
    assert property (@(posedge i_clk) !i_rst_n || (owed_r <= OWED_W'(VFIFO_DEPTH)));
    p_seq_next :
    assert property (@(posedge i_clk) !i_rst_n || (i_seq_next == accept_count_r));
    p_count_steps :
    assert property (@(posedge i_clk) !i_rst_n || (&count_step_ok));
    p_sent_count :
    assert property (@(posedge i_clk)
      !i_rst_n || (sent_seq_r + SEQ_W'(i_fifo_count) == stage_count_r[LAST]));
    p_stage_hdr :
    assert property (@(posedge i_clk) !i_rst_n || ((i_stage_valid & stage_hdr) == accepted_r));
    p_stage_seq :
    assert property (@(posedge i_clk) !i_rst_n || (&stage_seq_ok));
    p_fifo_seq :
    assert property (@(posedge i_clk) !i_rst_n || (&fifo_seq_ok));
    p_fifo_pointers :
    assert property (@(posedge i_clk)
      !i_rst_n || (i_fifo_wr_ptr == FIFO_PW'(i_fifo_rd_ptr + FIFO_PW'(i_fifo_count))));
    p_s22_seq :
    assert property (@(posedge i_clk)
      !(i_rst_n && i_stage_valid[LAST-1] && stage_hdr[LAST-1]) || (i_s22_seq == stage_seq[LAST-1]));
    p_s23_seq :
    assert property (@(posedge i_clk)
      !(i_rst_n && i_stage_valid[LAST] && stage_hdr[LAST]) || (i_s23_seq == stage_seq[LAST]));
  end

  // every header sees all old or all new settings
  if (COMMIT_ON) begin : g_commit
    p_item_valid :
    assert property (@(posedge i_clk) !i_rst_n || (i_stage_valid == item_r));
    p_item_bank :
    assert property (@(posedge i_clk) !i_rst_n || (&stage_bank_ok));
    p_flip_idle :
    assert property (@(posedge i_clk)
      !(i_rst_n && started_r && (i_bank != bank_r)) || !in_use_r[i_bank]);
    p_bank_held :
    assert property (@(posedge i_clk) !(i_rst_n && started_r) || (&bank_held));
    p_grace_with_flip :
    assert property (@(posedge i_clk) !(i_rst_n && i_grace_start) || i_bank_apply);
    p_halves_agree :
    assert property (@(posedge i_clk) !i_rst_n || (i_commit_low == i_commit_high));
    p_key_quiet :
    assert property (@(posedge i_clk) !(i_rst_n && started_r && (i_key != key_r)) || key_quiet_r);
  end

  // phases entered only by their own events
  if (PHASE_ON) begin : g_phase
    // the proof takes no flow stored twice from the table proofs, and simulation checks it
    a_one_match :
    assume property (@(posedge i_clk) !i_rst_n || one_match);

    p_open_entered :
    assert property (@(posedge i_clk) !i_rst_n || open_ok);
    p_opening_entered :
    assert property (@(posedge i_clk) !i_rst_n || opening_ok);
    p_learned_entered :
    assert property (@(posedge i_clk) !i_rst_n || learned_ok);
  end

  // cookie decision against the cut mac
  if (COOKIE_ON) begin : g_cookie
    p_cookie_check :
    assert property (@(posedge i_clk) !(i_rst_n && s20_hdr) || (i_cookie_ok == s20_ref_ok_r));
    p_cookie_issued :
    assert property (@(posedge i_clk)
      !(i_rst_n && s20_hdr && (i_commit_info.row == ROW_IN_SYN) && i_commit_info.mac_needed) ||
      (i_syn_cookie == s20_ref_cookie_r));
    p_synack_value :
    assert property (@(posedge i_clk)
      !(i_rst_n && s21_hdr_r && s21_mac_r && i_decision_valid && (i_decision.action == ACT_SYNACK)) ||
      (i_decision.value == s21_ref_cookie_r));
  end

  // verdict reasons that follow the cookie, and a syn-ack only behind a mac
  // both lean on table contents and classification many stages back, so they run in simulation
  if (REASON_ON) begin : g_reason
    p_cookie_reason :
    assert property (@(posedge i_clk)
      !(i_rst_n && s21_hdr_r && (s21_row_r == ROW_IN_ACK) && (s21_mode_r == MODE_PROTECT)) ||
      (cookie_reason == (s21_ref_ok_r && cookie_column)));
    p_synack_mac :
    assert property (@(posedge i_clk)
      !(i_rst_n && s21_hdr_r && i_decision_valid && (i_decision.action == ACT_SYNACK)) || s21_mac_r);
  end

endmodule

`ifndef SYN_PHASE_CHECKS
`define SYN_PHASE_CHECKS 5'b11111
`endif

bind shm_syn_top shm_syn_phase_props #(
    .CHECKS(`SYN_PHASE_CHECKS)
) u_phase_props (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_hdr_accept    (hdr_accept),
    .i_item_valid    (item_valid),
    .i_init_done     (init_done),
    .i_init_settled  (u_age.init_count_r == u_age.INIT_LAST_BUSY + 1'b1),
    .i_verdict_valid (o_m_axis_verdict_tvalid),
    .i_verdict_ready (i_m_axis_verdict_tready),
    .i_verdict_seq   (o_m_axis_verdict_tdata[VERDICT_W-1-:SEQ_W]),
    .i_seq_next      (seq_r),
    .i_stage_valid   (valid_r),
    .i_tag           (tag),
    .i_out_valid     (verdict_valid),
    .i_s22_seq       (verdict_s22_r.seq),
    .i_s23_seq       (verdict_s23_r.seq),
    .i_fifo_push     (u_verdict.vfifo_push),
    .i_fifo_pop      (u_verdict.vfifo_pop),
    .i_fifo_count    (u_verdict.vfifo_count),
    .i_fifo_rd_ptr   (u_verdict.u_vfifo.rd_ptr_r),
    .i_fifo_wr_ptr   (u_verdict.u_vfifo.wr_ptr_r),
    .i_fifo_mem      (u_verdict.u_vfifo.mem),
    .i_bank          (active_bank),
    .i_banks         (banks),
    .i_bank_apply    (u_cfg.commit_apply),
    .i_commit_low    ({u_cfg.u_bank_low.o_pending, u_cfg.u_bank_low.o_apply, u_cfg.u_bank_low.o_sel}),
    .i_commit_high   ({u_cfg.u_bank_high.o_pending, u_cfg.u_bank_high.o_apply, u_cfg.u_bank_high.o_sel}),
    .i_grace_start   (grace_start),
    .i_key           (key),
    .i_occupancy     (occupancy),
    .i_s19_valid     (u_flow.s19_valid_r),
    .i_s19_info      (u_flow.i_info),
    .i_s19_parity    (u_flow.u_pipe.s19_ctx_r.slot[0]),
    .i_mac           (mac[shm_syn_pkg::MAC_BITS-1:0]),
    .i_commit_valid  (u_flow.s20_valid_r),
    .i_commit_ctx    (u_flow.s20_ctx_r),
    .i_commit_info   (u_flow.s20_info_r),
    .i_commit_row    (u_flow.u_commit.row),
    .i_commit_match  (u_flow.u_commit.match),
    .i_commit_hit    (u_flow.u_commit.hit_ways),
    .i_commit_write  (u_flow.write_nxt),
    .i_commit_row_nxt(u_flow.row_nxt),
    .i_cookie_ok     (u_flow.s20_cookie_ok),
    .i_syn_cookie    (u_flow.s20_syn_cookie_r),
    .i_decision_valid(u_flow.s21_valid_r),
    .i_decision      (u_flow.s21_decision_r)
);
