module shm_syn_decide
  import shm_syn_pkg::*;
(
    input  logic                      i_hdr,
    input  logic                      i_sw,
    /* verilator lint_off UNUSEDSIGNAL */  // class fields for the verdict and the hashes
    input  item_info_t                i_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_cookie_ok,
    input  logic        [       31:0] i_syn_cookie,
    input  logic                      i_hit,
    /* verilator lint_off UNUSEDSIGNAL */  // the fingerprint and valid bit are known at a hit
    input  flow_entry_t               i_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_refresh,
    input  logic                      i_full,
    input  logic        [       31:0] i_offset,
    input  logic        [       31:0] i_reset_value,
    input  logic                      i_cookie_same,
    input  logic        [MS_BITS-1:0] i_expiry_handshake,
    input  logic        [MS_BITS-1:0] i_expiry_idle,
    input  logic        [MS_BITS-1:0] i_expiry_close,
    output decision_t                 o_decision,
    output logic                      o_update,
    output logic                      o_release,
    output logic        [        3:0] o_release_cause,
    output logic                      o_reuse,
    output logic                      o_insert,
    output logic                      o_refused,
    output logic        [        3:0] o_insert_cause,
    output flow_entry_t               o_entry,
    output logic                      o_fresh
);

  function automatic flow_entry_t new_entry(logic learned, phase_e phase, logic [31:0] value);
    flow_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.learned = learned;
    entry.phase = phase;
    entry.value = value;
    return entry;
  endfunction

  // entry classes
  logic protect;
  logic proxied;
  logic rst_row;
  logic rst_closing;
  logic closing_reuse;
  logic as_open;
  /* verilator lint_off UNUSEDSIGNAL */  // the editor takes the options of an echoed cookie
  cookie_t cookie;
  /* verilator lint_on UNUSEDSIGNAL */
  column_e column;
  action_e kind_action;
  logic [31:0] kind_value;

  assign protect = i_info.mode == MODE_PROTECT;
  assign proxied = !i_entry.learned;
  assign rst_row = (i_info.row == ROW_IN_RST) || (i_info.row == ROW_OUT_RST);
  assign cookie = cookie_t'(i_info.cookie_rx);

  // a closing entry without both fin flags was reached by an rst, and every header other than an
  // rst or an inbound syn takes it back to open
  assign rst_closing = (i_entry.phase == PHASE_CLOSING) && !(i_entry.fin_in && i_entry.fin_out);
  assign closing_reuse = i_hit && (i_entry.phase == PHASE_CLOSING) &&
      (i_info.row == ROW_IN_ACK) && protect && i_cookie_ok;
  assign as_open = i_hit && ((i_entry.phase == PHASE_OPEN) ||
                             (rst_closing && !rst_row && (i_info.row != ROW_IN_SYN)));
  assign kind_action = proxied ? ACT_FORWARD : ACT_PASS;
  assign kind_value = proxied ? i_entry.value : '0;

  always_comb begin
    if (!i_hit) begin
      column = COL_NO_ENTRY;
    end else begin
      case (i_entry.phase)
        PHASE_OPENING: column = COL_OPENING;
        PHASE_OPEN: column = i_entry.learned ? COL_PASSTHRU : COL_OPEN;
        default: column = COL_CLOSING;
      endcase
    end
  end

  // state table
  action_e action;
  reason_e reason;
  logic [31:0] value;
  logic [15:0] mss;
  logic [WSCALE_W-1:0] wscale;
  logic sack_ok;
  logic update;
  logic release_hit;
  logic [3:0] release_cause;
  logic reuse;
  logic insert_req;
  logic [3:0] insert_cause;
  logic fresh;
  logic refresh_cell;
  flow_entry_t entry;

  always_comb begin
    action = ACT_PASS;
    reason = RSN_UNPROTECTED;
    value = '0;
    mss = '0;
    wscale = '0;
    sack_ok = 1'b0;
    update = 1'b0;
    release_hit = 1'b0;
    release_cause = CAUSE_REL_SOFTWARE;
    reuse = 1'b0;
    insert_req = 1'b0;
    insert_cause = CAUSE_INS_COOKIE;
    fresh = 1'b0;
    refresh_cell = 1'b0;
    entry = i_entry;
    entry.valid = 1'b1;
    entry.fp = '0;

    if (i_hdr && i_info.spoofed) begin
      action = ACT_DROP;
      reason = RSN_SPOOFED;

    end else if (i_hdr && (i_info.row == ROW_NONE)) begin
      action = ACT_PASS;
      reason = RSN_UNPROTECTED;

    end else if (i_hdr && !i_hit) begin
      reason = RSN_UNTRACKED;
      case (i_info.row)
        ROW_IN_SYN: begin
          if (protect) begin
            action = ACT_SYNACK;
            reason = RSN_COOKIE_SENT;
          end
        end
        ROW_IN_ACK: begin
          if (protect && i_cookie_ok) begin
            insert_req = 1'b1;
            insert_cause = CAUSE_INS_COOKIE;
            entry = new_entry(1'b0, PHASE_OPENING, i_info.cookie_rx);
            fresh = 1'b1;
            if (i_full) begin
              action = ACT_DROP;
              reason = RSN_TABLE_FULL;
            end else begin
              action = ACT_OPEN;
              reason = RSN_COOKIE_VALID;
            end
          end else if (protect && i_info.learning) begin
            reason = RSN_GRACE_PASS;
          end else if (protect) begin
            action = ACT_DROP;
            reason = RSN_BAD_COOKIE;
          end
        end
        ROW_IN_RST: begin
          if (protect) begin
            action = ACT_DROP;
            reason = RSN_NO_FLOW;
          end
        end
        ROW_IN_OTHER: begin
          if (protect) begin
            action = ACT_DROP;
            reason = RSN_INVALID;
          end
        end
        ROW_OUT_OTHER: begin
          if (i_info.learning && i_info.ack_bearing) begin
            insert_req = 1'b1;
            insert_cause = CAUSE_INS_LEARNED;
            entry = new_entry(1'b1, PHASE_OPEN, '0);
            fresh = 1'b1;
            reason = i_full ? RSN_LEARN_FULL : RSN_LEARNED;
          end
        end
        default: ;
      endcase

    end else if (i_hdr && closing_reuse) begin
      reuse = 1'b1;
      insert_cause = CAUSE_INS_COOKIE;
      entry = new_entry(1'b0, PHASE_OPENING, i_info.cookie_rx);
      fresh = 1'b1;
      action = ACT_OPEN;
      reason = RSN_REUSED;

    end else if (i_hdr && (i_entry.phase == PHASE_OPENING)) begin
      action = ACT_DROP;
      reason = RSN_OPENING;
      case (i_info.row)
        ROW_IN_SYN: begin
          action = protect ? ACT_SYNACK : ACT_PASS;
          reason = protect ? RSN_SYN_OPENING : RSN_UNTRACKED;
        end
        ROW_IN_ACK: begin
          if (protect && i_cookie_ok) begin
            action = ACT_OPEN;
            reason = RSN_OPEN_AGAIN;
            if (!i_cookie_same) begin
              update = 1'b1;
              entry.value = i_info.cookie_rx;
              fresh = 1'b1;
            end
          end
        end
        ROW_IN_RST: begin
          reason = RSN_CLIENT_RESET;
          release_hit = 1'b1;
          release_cause = CAUSE_REL_CLIENT_RESET;
        end
        ROW_OUT_SYNACK: begin
          action = ACT_ESTABLISH;
          reason = RSN_ESTABLISHED;
          value = i_offset;
          update = 1'b1;
          entry.phase = PHASE_OPEN;
          entry.value = i_offset;
          fresh = 1'b1;
        end
        ROW_OUT_RST: begin
          action = ACT_RESET;
          reason = RSN_SERVER_RESET;
          value = i_reset_value;
          release_hit = 1'b1;
          release_cause = CAUSE_REL_SERVER_RESET;
        end
        default: ;
      endcase

    end else if (i_hdr && as_open) begin
      action = kind_action;
      reason = RSN_TRACKED;
      value  = kind_value;
      if (rst_closing) begin
        update = 1'b1;
        entry.phase = PHASE_OPEN;
        fresh = 1'b1;
      end
      case (i_info.row)
        ROW_IN_SYN: reason = RSN_SYN_TRACKED;
        ROW_IN_ACK: begin
          entry.fin_in = i_entry.fin_in || i_info.fin;
          refresh_cell = 1'b1;
        end
        ROW_OUT_SYNACK: begin
          if (proxied) begin
            action = ACT_ESTABLISH;
            reason = RSN_ESTABLISH_AGAIN;
          end
        end
        ROW_OUT_OTHER: begin
          entry.fin_out = i_entry.fin_out || i_info.fin;
          refresh_cell  = 1'b1;
        end
        ROW_IN_RST, ROW_OUT_RST: begin
          update = 1'b1;
          entry.phase = PHASE_CLOSING;
          fresh = 1'b1;
        end
        default: ;
      endcase
      if (entry.fin_in && entry.fin_out) begin
        update = 1'b1;
        entry.phase = PHASE_CLOSING;
        fresh = 1'b1;
      end else if ((entry.fin_in != i_entry.fin_in) || (entry.fin_out != i_entry.fin_out)) begin
        update = 1'b1;
      end
      if (refresh_cell && i_refresh) begin
        update = 1'b1;
        fresh  = 1'b1;
      end

    end else if (i_hdr) begin
      action = kind_action;
      reason = RSN_TRACKED;
      value  = kind_value;
      if (i_info.row == ROW_IN_SYN) begin
        if (protect) begin
          action = ACT_SYNACK;
          reason = RSN_SYN_CLOSING;
        end else begin
          reason = RSN_SYN_TRACKED;
        end
      end else if (i_refresh) begin
        update = 1'b1;
        fresh  = 1'b1;
      end

    end else if (i_sw && (i_info.sw_op == OP_INSERT)) begin
      entry = new_entry(i_info.sw_learned, PHASE_OPEN, i_info.sw_learned ? '0 : i_info.sw_value);
      fresh = 1'b1;
      insert_cause = CAUSE_INS_SOFTWARE;
      update = i_hit;
      insert_req = !i_hit;

    end else if (i_sw && (i_info.sw_op == OP_DELETE)) begin
      release_hit   = i_hit;
      release_cause = CAUSE_REL_SOFTWARE;
    end

    // fields of the editor
    if (action == ACT_SYNACK) begin
      value = i_syn_cookie;
      mss = i_info.adv_mss;
      wscale = i_info.adv_wscale;
      sack_ok = i_info.syn_options.sack_ok;
    end else if (action == ACT_OPEN) begin
      value = i_info.cookie_rx;
      mss = i_info.open_mss;
      wscale = cookie.wscale;
      sack_ok = cookie.sack_ok;
    end

    // new expiry
    if (fresh) begin
      case (entry.phase)
        PHASE_OPENING: entry.expiry = i_expiry_handshake;
        PHASE_OPEN: entry.expiry = i_expiry_idle;
        default: entry.expiry = i_expiry_close;
      endcase
    end
  end

  assign o_decision.action = action;
  assign o_decision.reason = reason;
  assign o_decision.column = (i_hdr && !i_info.spoofed && (i_info.row != ROW_NONE)) ?
      column : COL_NONE;
  assign o_decision.value = value;
  assign o_decision.mss = mss;
  assign o_decision.wscale = wscale;
  assign o_decision.sack_ok = sack_ok;

  assign o_update = update;
  assign o_release = release_hit;
  assign o_release_cause = release_cause;
  assign o_reuse = reuse;
  assign o_insert = insert_req && !i_full;
  assign o_refused = insert_req && i_full;
  assign o_insert_cause = insert_cause;
  assign o_entry = entry;
  assign o_fresh = fresh;

`ifndef SYNTHESIS
  always_comb begin
    assert ($onehot0({update, release_hit, reuse, insert_req}))
    else $error("more than one table change for one item");
    assert (!(update || release_hit || reuse) || i_hit)
    else $error("change of a live entry without a hit");
    assert (!insert_req || !i_hit)
    else $error("insert of a flow that is live");
    assert (!(i_hdr && (i_info.row == ROW_IN_SYN)) || !(update || release_hit || reuse || insert_req))
    else $error("a syn changed the table");
    assert (!(i_hdr && (i_info.row == ROW_NONE)) || !(update || release_hit || reuse || insert_req))
    else $error("unprotected or spoofed header changed the table");
  end
`endif

endmodule
