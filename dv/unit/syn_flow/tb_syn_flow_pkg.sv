package tb_syn_flow_pkg;
  import shm_syn_pkg::*;

  localparam int MAX_RECS = RECS_PER_ITEM;

  // cells of the state table, and further cases the reference took
  typedef enum int {
    CASE_UNPROTECTED,
    CASE_SPOOFED,
    CASE_COOKIE_INSERT,
    CASE_LEARN_INSERT,
    CASE_SW_INSERT,
    CASE_REFUSED,
    CASE_OVERFLOW_QUIET,
    CASE_OWN_EXPIRED_REUSE,
    CASE_REPLACE_EXPIRED,
    CASE_CLOSING_REUSE,
    CASE_OPEN_AGAIN_SAME,
    CASE_OPEN_AGAIN_NEW,
    CASE_FIN_TO_CLOSING,
    CASE_RST_CLOSING_BACK,
    CASE_REFRESH,
    CASE_NO_REFRESH,
    CASE_SW_REWRITE,
    CASE_SW_DELETE,
    CASE_SW_READ,
    CASE_SW_NOT_FOUND,
    CASE_SCAN_RELEASE,
    CASE_SCAN_KEEP,
    CASE_CLEAR_RELEASE,
    CASE_INIT,
    CASE_TIE_LOWER_SUBTABLE,
    CASE_LATER_SUBTABLE,
    CASE_OWN_REUSE_BESIDE_FREE,
    CASE_INSERT_SUBTABLE_0,
    CASE_INSERT_SUBTABLE_1,
    CASE_INSERT_SUBTABLE_2,
    CASE_INSERT_SUBTABLE_3,
    CASE_COUNT
  } flow_case_e;

  // one item as the unit sees it at S17 and S19
  typedef struct {
    item_ctx_t            ctx;
    logic                 lookup;
    logic [HASH_W-1:0]    hash;
    item_info_t           info;
    logic [HASH_W-1:0]    mac;
    logic [TIMEOUT_W-1:0] handshake_ms;
    logic [TIMEOUT_W-1:0] idle_ms;
    logic [TIMEOUT_W-1:0] close_ms;
  } flow_item_t;

  typedef struct {
    bit         check_decision;
    decision_t  decision;
    record_t    recs[$];
    bit         tuple[$];
    bit         sw_done;
    sw_resp_t   sw_resp;
    bit         sw_place_checked;
    bit         sw_entry_checked;
    bit         refused;
    int         occupancy_delta;
    int         row;
    int         column;
    flow_case_e cases[$];
    // sets this item changed, as subtable * SETS + set
    int         changed[$];
    // sets this item read
    int         read[$];
  } flow_expect_t;

  typedef struct {
    bit found;
    int subtable;
    int way;
  } place_t;

  function automatic int set_of(logic [HASH_W-1:0] hash, int subtable);
    if (SETS == 1) return 0;
    return int'((hash >> (SET_BITS * subtable)) & 64'(SETS - 1));
  endfunction

  // the hash less the sub-table's own index bits, cut to the fingerprint width
  function automatic logic [FP_W-1:0] fp_of(logic [HASH_W-1:0] hash, int subtable);
    logic [HASH_W-1:0] low;
    logic [HASH_W-1:0] high;
    low  = hash & ((64'd1 << (SET_BITS * subtable)) - 64'd1);
    high = (hash >> (SET_BITS * (subtable + 1))) << (SET_BITS * subtable);
    return FP_W'(high | low);
  endfunction

  function automatic bit alive(flow_entry_t entry, logic [MS_BITS-1:0] now);
    logic signed [MS_BITS-1:0] left;
    left = signed'(entry.expiry - now);
    return entry.valid && left > 0;
  endfunction

  function automatic bit needs_refresh(flow_entry_t entry, logic [MS_BITS-1:0] now,
                                       logic [TIMEOUT_W-1:0] timeout);
    logic signed [MS_BITS:0] left;
    logic signed [MS_BITS:0] limit;
    logic [TIMEOUT_W-1:0] eighth;
    left   = (MS_BITS + 1)'(signed'(entry.expiry - now));
    eighth = timeout >> 3;
    limit  = signed'((MS_BITS + 1)'(timeout - eighth));
    return left < limit;
  endfunction

  function automatic rec_state_t state_of(flow_entry_t entry, logic ipv4);
    rec_state_t state;
    state.reserved = 1'b0;
    state.ipv4 = ipv4;
    state.learned = entry.learned;
    state.fin_out = entry.fin_out;
    state.fin_in = entry.fin_in;
    state.valid = entry.valid;
    state.phase = entry.phase;
    return state;
  endfunction

  /* verilator lint_off DECLFILENAME */  // the reference class belongs to the testbench package
  class flow_model;
    /* verilator lint_on DECLFILENAME */
    flow_entry_t entries[SUBTABLES][SETS][WAYS];
    bit defined[SUBTABLES][SETS];
    bit overflow_written;
    logic [MS_BITS-1:0] overflow_ms;
    int undefined_reads;
    int occupancy;

    function new();
      reset();
      undefined_reads = 0;
    endfunction

    // the rows keep their contents over a reset, but nothing may rely on them before the init ops
    function void reset();
      for (int t = 0; t < SUBTABLES; t++) begin
        for (int s = 0; s < SETS; s++) defined[t][s] = 0;
      end
      overflow_written = 0;
      occupancy = 0;
    endfunction

    function void add_release(ref flow_expect_t e, input flow_item_t it, int subtable, int set,
                              int way, logic [3:0] cause);
      record_t rec = '0;
      flow_entry_t old = entries[subtable][set][way];
      rec.kind = REC_RELEASE;
      rec.cause = cause;
      rec.subtable = 4'(subtable);
      rec.way = 4'(way);
      rec.set = 16'(set);
      rec.state = state_of(old, 1'b0);
      rec.ms = it.ctx.ms;
      rec.fp = 64'(old.fp);
      rec.value = old.value;
      rec.expiry = old.expiry;
      e.recs.push_back(rec);
      e.tuple.push_back(0);
      e.occupancy_delta--;
      occupancy--;
    endfunction

    function void add_insert(ref flow_expect_t e, input flow_item_t it, int subtable, int set,
                             int way, flow_entry_t entry, logic [3:0] cause);
      record_t rec = '0;
      rec.kind = REC_INSERT;
      rec.cause = cause;
      rec.subtable = 4'(subtable);
      rec.way = 4'(way);
      rec.set = 16'(set);
      rec.state = state_of(entry, it.info.ipv4);
      rec.ms = it.ctx.ms;
      rec.fp = 64'(entry.fp);
      rec.value = entry.value;
      rec.expiry = entry.expiry;
      e.recs.push_back(rec);
      e.tuple.push_back(1);
      e.occupancy_delta++;
      occupancy++;
    endfunction

    function void write(ref flow_expect_t e, input int subtable, int set, int way,
                        flow_entry_t entry);
      entries[subtable][set][way] = entry;
      e.changed.push_back(subtable * SETS + set);
    endfunction

    // a live way of the flow, and a valid but expired one
    function place_t find(flow_item_t it, bit live);
      place_t place = '{0, 0, 0};
      int set;
      flow_entry_t entry;
      for (int t = 0; t < SUBTABLES; t++) begin
        set = set_of(it.hash, t);
        for (int w = 0; w < WAYS; w++) begin
          entry = entries[t][set][w];
          if (!place.found && entry.valid && entry.fp == fp_of(
                  it.hash, t
              ) && alive(
                  entry, it.ctx.ms
              ) == live) begin
            place = '{1, t, w};
          end
        end
      end
      return place;
    endfunction

    // insert order: the flow's own expired way, then the set with the most available ways
    function bit insert(ref flow_expect_t e, input flow_item_t it, flow_entry_t entry,
                        logic [3:0] cause, output place_t place);
      place_t own;
      int best_count;
      int count;
      int set;
      int way;
      bit tie;
      bit free_seen;
      flow_entry_t old;

      own = find(it, 0);
      if (own.found) begin
        free_seen = 0;
        for (int t = 0; t < SUBTABLES; t++) begin
          for (int w = 0; w < WAYS; w++) begin
            if (!entries[t][set_of(it.hash, t)][w].valid) free_seen = 1;
          end
        end
        if (free_seen) e.cases.push_back(CASE_OWN_REUSE_BESIDE_FREE);
        set = set_of(it.hash, own.subtable);
        entry.fp = fp_of(it.hash, own.subtable);
        add_release(e, it, own.subtable, set, own.way, CAUSE_REL_REUSE);
        write(e, own.subtable, set, own.way, entry);
        add_insert(e, it, own.subtable, set, own.way, entry, cause);
        e.cases.push_back(CASE_OWN_EXPIRED_REUSE);
        place = own;
        return 1;
      end

      best_count = 0;
      place = '{0, 0, 0};
      tie = 0;
      for (int t = 0; t < SUBTABLES; t++) begin
        set   = set_of(it.hash, t);
        count = 0;
        for (int w = 0; w < WAYS; w++) begin
          if (!alive(entries[t][set][w], it.ctx.ms)) count++;
        end
        if (count > best_count) begin
          best_count = count;
          place = '{1, t, 0};
          tie = 0;
        end else if (count == best_count && count != 0) begin
          tie = 1;
        end
      end
      if (!place.found) return 0;
      if (tie) e.cases.push_back(CASE_TIE_LOWER_SUBTABLE);
      if (place.subtable != 0) e.cases.push_back(CASE_LATER_SUBTABLE);

      set = set_of(it.hash, place.subtable);
      way = -1;
      for (int w = WAYS - 1; w >= 0; w--) begin
        if (!entries[place.subtable][set][w].valid) way = w;
      end
      if (way < 0) begin
        for (int w = WAYS - 1; w >= 0; w--) begin
          if (!alive(entries[place.subtable][set][w], it.ctx.ms)) way = w;
        end
      end
      place.way = way;

      old = entries[place.subtable][set][way];
      if (old.valid) begin
        add_release(e, it, place.subtable, set, way, CAUSE_REL_REPLACE);
        e.cases.push_back(CASE_REPLACE_EXPIRED);
      end
      entry.fp = fp_of(it.hash, place.subtable);
      write(e, place.subtable, set, way, entry);
      add_insert(e, it, place.subtable, set, way, entry, cause);
      e.cases.push_back(flow_case_e'(int'(CASE_INSERT_SUBTABLE_0) + place.subtable));
      return 1;
    endfunction

    // the record carries the value that the refused entry would have held
    function void overflow(ref flow_expect_t e, input flow_item_t it, logic [31:0] value);
      record_t rec = '0;
      e.refused = 1;
      e.cases.push_back(CASE_REFUSED);
      if (overflow_written && overflow_ms == it.ctx.ms) begin
        e.cases.push_back(CASE_OVERFLOW_QUIET);
        return;
      end
      overflow_written = 1;
      overflow_ms = it.ctx.ms;
      rec.kind = REC_OVERFLOW;
      rec.cause = CAUSE_OVF_FULL;
      rec.state.ipv4 = it.info.ipv4;
      rec.ms = it.ctx.ms;
      rec.value = value;
      e.recs.push_back(rec);
      e.tuple.push_back(1);
    endfunction

    function void scan(ref flow_expect_t e, input flow_item_t it);
      int subtable;
      int set;
      logic [3:0] cause;
      flow_entry_t entry;
      subtable = int'(it.ctx.maint_pos) >> SET_BITS;
      set = (SETS == 1) ? 0 : int'(it.ctx.maint_pos) % SETS;
      e.read.push_back(subtable * SETS + set);
      if (!defined[subtable][set]) undefined_reads++;
      for (int w = 0; w < WAYS; w++) begin
        entry = entries[subtable][set][w];
        if (!entry.valid) continue;
        if (it.ctx.clear) begin
          cause = CAUSE_REL_CLEAR;
          e.cases.push_back(CASE_CLEAR_RELEASE);
        end else if (alive(entry, it.ctx.ms)) begin
          e.cases.push_back(CASE_SCAN_KEEP);
          continue;
        end else begin
          e.cases.push_back(CASE_SCAN_RELEASE);
          case (entry.phase)
            PHASE_OPENING: cause = CAUSE_REL_HANDSHAKE;
            PHASE_CLOSING: cause = CAUSE_REL_CLOSED;
            default: cause = CAUSE_REL_IDLE;
          endcase
        end
        add_release(e, it, subtable, set, w, cause);
        entry.valid = 0;
        write(e, subtable, set, w, entry);
      end
    endfunction

    function void init(ref flow_expect_t e, input flow_item_t it);
      int set;
      set = (SETS == 1) ? 0 : int'(it.ctx.maint_pos) % SETS;
      e.cases.push_back(CASE_INIT);
      for (int t = 0; t < SUBTABLES; t++) begin
        for (int w = 0; w < WAYS; w++) entries[t][set][w] = '0;
        defined[t][set] = 1;
        e.changed.push_back(t * SETS + set);
      end
    endfunction

    function void software(ref flow_expect_t e, input flow_item_t it);
      place_t live;
      place_t place;
      flow_entry_t entry;
      int set;

      live = find(it, 1);
      e.sw_done = 1;
      e.sw_resp = '0;
      if (live.found) begin
        set = set_of(it.hash, live.subtable);
        e.sw_resp.subtable = SUB_W'(live.subtable);
        e.sw_resp.set = SET_W'(set);
        e.sw_resp.way = WAY_W'(live.way);
        e.sw_resp.entry = entries[live.subtable][set][live.way];
      end

      case (it.info.sw_op)
        OP_INSERT: begin
          entry = '0;
          entry.valid = 1;
          entry.learned = it.info.sw_learned;
          entry.phase = PHASE_OPEN;
          entry.value = it.info.sw_learned ? '0 : it.info.sw_value;
          entry.expiry = it.ctx.ms + MS_BITS'(it.idle_ms);
          if (live.found) begin
            entry.fp = fp_of(it.hash, live.subtable);
            write(e, live.subtable, set, live.way, entry);
            e.sw_resp.result   = RES_UPDATED;
            e.sw_place_checked = 1;
            e.cases.push_back(CASE_SW_REWRITE);
          end else if (insert(e, it, entry, CAUSE_INS_SOFTWARE, place)) begin
            e.sw_resp.result = RES_OK;
            e.sw_resp.subtable = SUB_W'(place.subtable);
            e.sw_resp.set = SET_W'(set_of(it.hash, place.subtable));
            e.sw_resp.way = WAY_W'(place.way);
            e.sw_place_checked = 1;
            e.cases.push_back(CASE_SW_INSERT);
          end else begin
            e.sw_resp.result = RES_FULL;
            overflow(e, it, entry.value);
          end
        end
        OP_DELETE: begin
          if (live.found) begin
            e.sw_resp.result   = RES_OK;
            e.sw_place_checked = 1;
            add_release(e, it, live.subtable, set, live.way, CAUSE_REL_SOFTWARE);
            entry = entries[live.subtable][set][live.way];
            entry.valid = 0;
            write(e, live.subtable, set, live.way, entry);
            e.cases.push_back(CASE_SW_DELETE);
          end else begin
            e.sw_resp.result = RES_NOT_FOUND;
            e.cases.push_back(CASE_SW_NOT_FOUND);
          end
        end
        default: begin
          if (live.found) begin
            e.sw_resp.result   = RES_OK;
            e.sw_place_checked = 1;
            e.sw_entry_checked = 1;
            e.cases.push_back(CASE_SW_READ);
          end else begin
            e.sw_resp.result = RES_NOT_FOUND;
            e.cases.push_back(CASE_SW_NOT_FOUND);
          end
        end
      endcase
    endfunction

    // expiry after a header that refreshes with the timeout of the entry's phase
    function flow_entry_t refreshed(ref flow_expect_t e, input flow_entry_t entry, flow_item_t it);
      logic [TIMEOUT_W-1:0] timeout;
      timeout = (entry.phase == PHASE_CLOSING) ? it.close_ms : it.idle_ms;
      if (needs_refresh(entry, it.ctx.ms, timeout)) begin
        entry.expiry = it.ctx.ms + MS_BITS'(timeout);
        e.cases.push_back(CASE_REFRESH);
      end else begin
        e.cases.push_back(CASE_NO_REFRESH);
      end
      return entry;
    endfunction

    // the open or passthru column, with fin handling and refresh where the row has them
    function flow_entry_t tracked(ref flow_expect_t e, input flow_entry_t entry, flow_item_t it,
                                  bit fin_row, bit refresh);
      flow_entry_t next = entry;
      if (fin_row && it.info.fin) begin
        if (it.info.outbound) next.fin_out = 1;
        else next.fin_in = 1;
      end
      if (next.fin_in && next.fin_out) begin
        next.phase  = PHASE_CLOSING;
        next.expiry = it.ctx.ms + MS_BITS'(it.close_ms);
        e.cases.push_back(CASE_FIN_TO_CLOSING);
      end else if (entry.phase == PHASE_CLOSING) begin
        next.phase  = PHASE_OPEN;
        next.expiry = it.ctx.ms + MS_BITS'(it.idle_ms);
        e.cases.push_back(CASE_RST_CLOSING_BACK);
      end else if (refresh) begin
        next = refreshed(e, next, it);
      end
      return next;
    endfunction

    function void header(ref flow_expect_t e, input flow_item_t it);
      place_t live;
      place_t place;
      flow_entry_t entry;
      flow_entry_t next;
      column_e column;
      decision_t d;
      logic [31:0] cookie;
      bit protect;
      bit valid_cookie;
      bit write_back;
      bit by_rst;
      bit opening_row;
      int set;

      d = '0;
      e.check_decision = 1;
      e.row = int'(it.info.row);
      if (!it.lookup) begin
        d.column = COL_NONE;
        if (it.info.spoofed) begin
          d.action = ACT_DROP;
          d.reason = RSN_SPOOFED;
          e.cases.push_back(CASE_SPOOFED);
        end else begin
          d.action = ACT_PASS;
          d.reason = RSN_UNPROTECTED;
          e.cases.push_back(CASE_UNPROTECTED);
        end
        e.column   = int'(COL_NONE);
        e.decision = d;
        return;
      end

      for (int t = 0; t < SUBTABLES; t++) begin
        set = set_of(it.hash, t);
        e.read.push_back(t * SETS + set);
        if (!defined[t][set]) undefined_reads++;
      end

      live  = find(it, 1);
      set   = set_of(it.hash, live.subtable);
      entry = live.found ? entries[live.subtable][set][live.way] : '0;
      if (!live.found) column = COL_NO_ENTRY;
      else if (entry.phase == PHASE_OPENING) column = COL_OPENING;
      else if (entry.phase == PHASE_CLOSING) column = COL_CLOSING;
      else if (entry.learned) column = COL_PASSTHRU;
      else column = COL_OPEN;
      d.column = column;
      e.column = int'(column);

      protect = it.info.mode == MODE_PROTECT;
      valid_cookie = protect && it.info.cookie_rx[MAC_BITS-1:0] == it.mac[MAC_BITS-1:0];
      cookie = {it.ctx.slot[0], it.info.syn_options, it.mac[MAC_BITS-1:0]};
      by_rst = column == COL_CLOSING && !(entry.fin_in && entry.fin_out);
      next = entry;
      write_back = 0;

      // the tracked verdict, forward with the offset or pass for a learned flow
      if (live.found) begin
        d.action = entry.learned ? ACT_PASS : ACT_FORWARD;
        d.reason = RSN_TRACKED;
        d.value  = entry.learned ? '0 : entry.value;
      end

      // a closing entry reached by an rst acts as open, except for an rst or an inbound syn
      opening_row = it.info.row == ROW_IN_SYN || it.info.row == ROW_IN_RST ||
          it.info.row == ROW_OUT_RST;
      if (by_rst && !opening_row && !(it.info.row == ROW_IN_ACK && valid_cookie)) begin
        column = entry.learned ? COL_PASSTHRU : COL_OPEN;
      end

      case (it.info.row)
        ROW_IN_SYN: begin
          if (column == COL_NO_ENTRY) begin
            if (protect) begin
              d.action = ACT_SYNACK;
              d.reason = RSN_COOKIE_SENT;
            end else begin
              d.action = ACT_PASS;
              d.reason = RSN_UNTRACKED;
            end
          end else if (column == COL_OPENING) begin
            if (protect) begin
              d.action = ACT_SYNACK;
              d.reason = RSN_SYN_OPENING;
            end else begin
              d.action = ACT_PASS;
              d.reason = RSN_UNTRACKED;
            end
          end else if (column == COL_CLOSING && protect) begin
            d.action = ACT_SYNACK;
            d.reason = RSN_SYN_CLOSING;
          end else begin
            d.reason = RSN_SYN_TRACKED;
          end
          if (d.action == ACT_SYNACK) begin
            d.value = cookie;
            d.mss = it.info.adv_mss;
            d.wscale = it.info.adv_wscale;
            d.sack_ok = it.info.syn_options.sack_ok;
          end
        end

        ROW_IN_ACK: begin
          case (column)
            COL_NO_ENTRY: begin
              if (!protect) begin
                d.action = ACT_PASS;
                d.reason = RSN_UNTRACKED;
              end else if (valid_cookie) begin
                next = '0;
                next.valid = 1;
                next.phase = PHASE_OPENING;
                next.value = it.info.cookie_rx;
                next.expiry = it.ctx.ms + MS_BITS'(it.handshake_ms);
                if (insert(e, it, next, CAUSE_INS_COOKIE, place)) begin
                  d.action = ACT_OPEN;
                  d.reason = RSN_COOKIE_VALID;
                  e.cases.push_back(CASE_COOKIE_INSERT);
                end else begin
                  d.action = ACT_DROP;
                  d.reason = RSN_TABLE_FULL;
                  overflow(e, it, it.info.cookie_rx);
                end
              end else if (it.ctx.grace) begin
                d.action = ACT_PASS;
                d.reason = RSN_GRACE_PASS;
              end else begin
                d.action = ACT_DROP;
                d.reason = RSN_BAD_COOKIE;
              end
            end
            COL_OPENING: begin
              if (valid_cookie) begin
                d.action = ACT_OPEN;
                d.reason = RSN_OPEN_AGAIN;
                if (it.info.cookie_rx != entry.value) begin
                  next.value  = it.info.cookie_rx;
                  next.expiry = it.ctx.ms + MS_BITS'(it.handshake_ms);
                  write_back  = 1;
                  e.cases.push_back(CASE_OPEN_AGAIN_NEW);
                end else begin
                  e.cases.push_back(CASE_OPEN_AGAIN_SAME);
                end
              end else begin
                d.action = ACT_DROP;
                d.reason = RSN_OPENING;
              end
            end
            COL_CLOSING: begin
              if (valid_cookie) begin
                next = '0;
                next.valid = 1;
                next.phase = PHASE_OPENING;
                next.fp = entry.fp;
                next.value = it.info.cookie_rx;
                next.expiry = it.ctx.ms + MS_BITS'(it.handshake_ms);
                add_release(e, it, live.subtable, set, live.way, CAUSE_REL_REUSE);
                write(e, live.subtable, set, live.way, next);
                add_insert(e, it, live.subtable, set, live.way, next, CAUSE_INS_COOKIE);
                d.action = ACT_OPEN;
                d.reason = RSN_REUSED;
                d.value  = '0;
                e.cases.push_back(CASE_CLOSING_REUSE);
              end else begin
                next = refreshed(e, entry, it);
                write_back = 1;
              end
            end
            default: begin
              next = tracked(e, entry, it, 1, 1);
              write_back = 1;
            end
          endcase
          if (d.action == ACT_OPEN) begin
            d.value = it.info.cookie_rx;
            d.mss = it.info.open_mss;
            d.wscale = it.info.cookie_rx[27:24];
            d.sack_ok = it.info.cookie_rx[23];
          end
        end

        ROW_IN_RST, ROW_OUT_RST: begin
          case (column)
            COL_NO_ENTRY: begin
              if (it.info.row == ROW_IN_RST && protect) begin
                d.action = ACT_DROP;
                d.reason = RSN_NO_FLOW;
              end else begin
                d.action = ACT_PASS;
                d.reason = RSN_UNTRACKED;
              end
            end
            COL_OPENING: begin
              if (it.info.row == ROW_IN_RST) begin
                d.action = ACT_DROP;
                d.reason = RSN_CLIENT_RESET;
                d.value  = '0;
                add_release(e, it, live.subtable, set, live.way, CAUSE_REL_CLIENT_RESET);
              end else begin
                d.action = ACT_RESET;
                d.reason = RSN_SERVER_RESET;
                d.value  = entry.value + 32'd1;
                add_release(e, it, live.subtable, set, live.way, CAUSE_REL_SERVER_RESET);
              end
              next.valid = 0;
              write_back = 1;
            end
            COL_CLOSING: begin
              next = refreshed(e, entry, it);
              write_back = 1;
            end
            default: begin
              next.phase  = PHASE_CLOSING;
              next.expiry = it.ctx.ms + MS_BITS'(it.close_ms);
              write_back  = 1;
            end
          endcase
        end

        ROW_IN_OTHER: begin
          case (column)
            COL_NO_ENTRY: begin
              if (protect) begin
                d.action = ACT_DROP;
                d.reason = RSN_INVALID;
              end else begin
                d.action = ACT_PASS;
                d.reason = RSN_UNTRACKED;
              end
            end
            COL_OPENING: begin
              d.action = ACT_DROP;
              d.reason = RSN_OPENING;
            end
            COL_CLOSING: begin
              next = refreshed(e, entry, it);
              write_back = 1;
            end
            default: begin
              next = tracked(e, entry, it, 0, 0);
              write_back = 1;
            end
          endcase
        end

        ROW_OUT_SYNACK: begin
          case (column)
            COL_NO_ENTRY: begin
              d.action = ACT_PASS;
              d.reason = RSN_UNTRACKED;
            end
            COL_OPENING: begin
              d.action = ACT_ESTABLISH;
              d.reason = RSN_ESTABLISHED;
              d.value = it.info.seq - entry.value;
              next.phase = PHASE_OPEN;
              next.value = d.value;
              next.expiry = it.ctx.ms + MS_BITS'(it.idle_ms);
              write_back = 1;
            end
            COL_OPEN: begin
              d.action = ACT_ESTABLISH;
              d.reason = RSN_ESTABLISH_AGAIN;
              next = tracked(e, entry, it, 0, 0);
              write_back = 1;
            end
            COL_CLOSING: begin
              next = refreshed(e, entry, it);
              write_back = 1;
            end
            default: begin
              next = tracked(e, entry, it, 0, 0);
              write_back = 1;
            end
          endcase
        end

        default: begin
          case (column)
            COL_NO_ENTRY: begin
              d.action = ACT_PASS;
              d.reason = RSN_UNTRACKED;
              if (it.info.learning && it.info.ack_bearing) begin
                next = '0;
                next.valid = 1;
                next.learned = 1;
                next.phase = PHASE_OPEN;
                next.expiry = it.ctx.ms + MS_BITS'(it.idle_ms);
                if (insert(e, it, next, CAUSE_INS_LEARNED, place)) begin
                  d.reason = RSN_LEARNED;
                  e.cases.push_back(CASE_LEARN_INSERT);
                end else begin
                  d.reason = RSN_LEARN_FULL;
                  overflow(e, it, '0);
                end
              end
            end
            COL_OPENING: begin
              d.action = ACT_DROP;
              d.reason = RSN_OPENING;
            end
            COL_CLOSING: begin
              next = refreshed(e, entry, it);
              write_back = 1;
            end
            default: begin
              next = tracked(e, entry, it, 1, 1);
              write_back = 1;
            end
          endcase
        end
      endcase

      if (write_back && next != entry) write(e, live.subtable, set, live.way, next);
      if (d.action == ACT_PASS || d.action == ACT_DROP) d.value = '0;
      e.decision = d;
    endfunction

    function flow_expect_t step(flow_item_t it);
      flow_expect_t e;
      e.check_decision = 0;
      e.decision = '0;
      e.recs = {};
      e.tuple = {};
      e.sw_done = 0;
      e.sw_resp = '0;
      e.sw_place_checked = 0;
      e.sw_entry_checked = 0;
      e.refused = 0;
      e.occupancy_delta = 0;
      e.row = -1;
      e.column = -1;
      e.cases = {};
      e.changed = {};
      e.read = {};
      case (it.ctx.kind)
        ITEM_INIT: init(e, it);
        ITEM_SCAN: scan(e, it);
        ITEM_SW: begin
          for (int t = 0; t < SUBTABLES; t++) begin
            e.read.push_back(t * SETS + set_of(it.hash, t));
            if (!defined[t][set_of(it.hash, t)]) undefined_reads++;
          end
          software(e, it);
        end
        default:   header(e, it);
      endcase
      return e;
    endfunction
  endclass

endpackage
