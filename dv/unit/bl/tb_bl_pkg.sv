package tb_bl_pkg;
  import shm_pkg::*;

  typedef enum int {
    PLAN_STALE,
    PLAN_EXISTS,
    PLAN_REFRESH,
    PLAN_FREE,
    PLAN_REPLACE,
    PLAN_FULL
  } plan_e;

  /* verilator lint_off DECLFILENAME */  // the classes of one testbench share this package
  /* verilator lint_off UNUSEDSIGNAL */  // member reads through handles are not seen by the check

  // xorshift64* so that runs repeat under any simulator seed
  class tb_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = (seed + 64'd1) * 64'h9E37_79B9_7F4A_7C15;
      if (state == 64'd0) begin
        state = 64'd1;
      end
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned bound);
      longint unsigned value;
      value = next() >> 16;
      return 32'(value % 64'(bound));
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

  class bl_txn;
    item_t item;
    sw_cmd_t cmd;
    logic [31:0] block_ms;

    // sketch side for directed items
    bit req_forced;
    bit insert_req;
    bit retry;

    // placement
    int unsigned gap;
    int unsigned ms_step;
    bit gen_bump;
    string name;

    // expectations written by hand, -1 when not given
    int exp_listed;
    int exp_s4_listed;
    int exp_done;
    int exp_records;
    int exp_result;

    // early lookup as seen at s4
    bit s4_seen;
    bit s4_listed;
    bit delete_ahead;

    function new();
      item = '0;
      cmd = '0;
      block_ms = 32'd1;
      req_forced = 1'b0;
      insert_req = 1'b0;
      retry = 1'b0;
      gap = 0;
      ms_step = 0;
      gen_bump = 1'b0;
      name = "";
      exp_listed = -1;
      exp_s4_listed = -1;
      exp_done = -1;
      exp_records = -1;
      exp_result = -1;
      s4_seen = 1'b0;
      s4_listed = 1'b0;
      delete_ahead = 1'b0;
    endfunction

    function bit is_kind(item_kind_e kind);
      return item.valid && (item.ctx.kind == kind);
    endfunction

    function bit is_bl_sw();
      return is_kind(ITEM_SW) &&
          (cmd.op == OP_BL_INSERT || cmd.op == OP_BL_DELETE || cmd.op == OP_BL_READ);
    endfunction
  endclass

  class bl_expect;
    bit listed;
    bit key_listed;
    bit other_listed;
    bit can_insert;
    bit insert_done;
    bit stored;
    bit hdr_store;
    bit sw_store;
    record_t records[$];
    bit sw_done;
    sw_resp_t sw_resp;
    int unsigned occupancy;

    function new();
      listed = 1'b0;
      key_listed = 1'b0;
      other_listed = 1'b0;
      can_insert = 1'b0;
      insert_done = 1'b0;
      stored = 1'b0;
      hdr_store = 1'b0;
      sw_store = 1'b0;
      sw_done = 1'b0;
      sw_resp = '0;
      occupancy = 0;
    endfunction
  endclass

  // sequential blacklist, one item at a time in pipeline order
  class bl_model;
    bl_row_t rows[int];
    int unsigned occupancy;
    int unsigned uninitialized_reads;

    function new();
      clear();
    endfunction

    function void clear();
      rows.delete();
      occupancy = 0;
      uninitialized_reads = 0;
    endfunction

    static function bit live(logic valid, logic [31:0] expiry, logic [31:0] now);
      int signed ahead;
      ahead = $signed(expiry - now);
      return valid && (ahead > 0);
    endfunction

    // record word laid out bit by bit as in the interface document
    static function record_t make_record(rec_kind_e kind, logic [3:0] cause, logic [1:0] way,
                                         logic [15:0] set, logic [63:0] key, logic [31:0] expiry);
      logic [127:0] word;
      word = '0;
      word[3:0] = kind;
      word[7:4] = cause;
      word[9:8] = way;
      word[31:16] = set;
      word[95:32] = key;
      word[127:96] = expiry;
      return record_t'(word);
    endfunction

    function bl_row_t fetch(int set);
      if (!rows.exists(set)) begin
        uninitialized_reads++;
        return '0;
      end
      return rows[set];
    endfunction

    function bit has_live_key(int set, logic [63:0] key, logic [31:0] now);
      bl_row_t row;
      row = fetch(set);
      for (int w = 0; w < BL_WAYS; w++) begin
        if (row[w].valid && row[w].key == key && live(row[w].valid, row[w].expiry, now)) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // a header is listed under its key or under the key of the other prefix mode
    function bit header_listed(bl_txn t);
      return has_live_key(int'(t.item.hash.bl_set), t.item.key, t.item.ctx.ms) ||
          has_live_key(int'(t.item.hash.bl_other_set), t.item.other_key, t.item.ctx.ms);
    endfunction

    function plan_e plan(int set, logic [63:0] key, logic [31:0] now, bit gen_ok, output int way);
      bl_row_t row;
      row = fetch(set);
      way = 0;
      if (!gen_ok) begin
        return PLAN_STALE;
      end
      for (int w = 0; w < BL_WAYS; w++) begin
        if (row[w].valid && row[w].key == key && live(row[w].valid, row[w].expiry, now)) begin
          way = w;
          return PLAN_EXISTS;
        end
      end
      for (int w = 0; w < BL_WAYS; w++) begin
        if (row[w].valid && row[w].key == key) begin
          way = w;
          return PLAN_REFRESH;
        end
      end
      for (int w = 0; w < BL_WAYS; w++) begin
        if (!row[w].valid) begin
          way = w;
          return PLAN_FREE;
        end
      end
      for (int w = 0; w < BL_WAYS; w++) begin
        if (!live(row[w].valid, row[w].expiry, now)) begin
          way = w;
          return PLAN_REPLACE;
        end
      end
      return PLAN_FULL;
    endfunction

    function void apply_insert(int set, plan_e outcome, int way, logic [63:0] key,
                               logic [31:0] expiry, logic [3:0] cause, bit quiet, bl_expect e);
      bl_row_t row;
      row = fetch(set);
      case (outcome)
        PLAN_STALE: begin
          if (!quiet) begin
            e.records.push_back(make_record(
                                REC_OVERFLOW, CAUSE_OVF_STALE, 2'(0), 16'(set), key, expiry));
          end
        end
        PLAN_FULL: begin
          if (!quiet) begin
            e.records.push_back(make_record(
                                REC_OVERFLOW, CAUSE_OVF_FULL, 2'(0), 16'(set), key, expiry));
          end
        end
        PLAN_REFRESH, PLAN_REPLACE: begin
          e.records.push_back(make_record(
                              REC_RELEASE,
                              outcome == PLAN_REFRESH ? CAUSE_REL_REFRESH : CAUSE_REL_REPLACE,
                              2'(way),
                              16'(set),
                              row[way].key,
                              row[way].expiry
                              ));
        end
        PLAN_FREE: begin
          occupancy++;
          e.stored = 1'b1;
        end
        default: begin
        end
      endcase
      if (outcome == PLAN_REFRESH || outcome == PLAN_REPLACE || outcome == PLAN_FREE) begin
        row[way].valid = 1'b1;
        row[way].key = key;
        row[way].expiry = expiry;
        rows[set] = row;
        e.records.push_back(make_record(REC_INSERT, cause, 2'(way), 16'(set), key, expiry));
      end
    endfunction

    function void software(bl_txn t, logic [31:0] now, bit gen_ok, bl_expect e);
      int set;
      int way;
      plan_e outcome;
      bl_row_t row;
      logic [31:0] expiry;
      bit found;

      set = int'(t.item.hash.bl_set);
      e.sw_done = t.is_bl_sw();
      e.sw_resp = '0;
      e.sw_resp.set = 16'(set);
      case (t.cmd.op)
        OP_BL_INSERT: begin
          expiry = now + ((t.cmd.arg != 0) ? t.cmd.arg : t.block_ms);
          outcome = plan(set, t.item.key, now, gen_ok, way);
          row = fetch(set);
          e.sw_store = outcome == PLAN_FREE;
          apply_insert(set, outcome, way, t.item.key, expiry, CAUSE_INS_SOFTWARE, 1'b0, e);
          case (outcome)
            PLAN_STALE: e.sw_resp.result = RES_STALE;
            PLAN_FULL:  e.sw_resp.result = RES_FULL;
            PLAN_EXISTS: begin
              e.sw_resp.result = RES_EXISTS;
              e.sw_resp.way = 2'(way);
              e.sw_resp.expiry = row[way].expiry;
            end
            default: begin
              e.sw_resp.result = RES_OK;
              e.sw_resp.way = 2'(way);
              e.sw_resp.expiry = expiry;
            end
          endcase
        end
        OP_BL_DELETE, OP_BL_READ: begin
          row   = fetch(set);
          found = 1'b0;
          way   = 0;
          for (int w = 0; w < BL_WAYS; w++) begin
            if (!found && row[w].valid && row[w].key == t.item.key) begin
              found = 1'b1;
              way   = w;
            end
          end
          if (found) begin
            e.sw_resp.result = RES_OK;
            e.sw_resp.way = 2'(way);
            e.sw_resp.expiry = row[way].expiry;
            if (t.cmd.op == OP_BL_DELETE) begin
              e.records.push_back(
                  make_record(
                  REC_RELEASE, CAUSE_REL_DELETE, 2'(way), 16'(set), row[way].key, row[way].expiry));
              row[way]  = '0;
              rows[set] = row;
              occupancy--;
            end
          end else begin
            e.sw_resp.result = RES_NOT_FOUND;
          end
        end
        default: begin
        end
      endcase
    endfunction

    // one item at s8
    function bl_expect step(bl_txn t, bit insert_req, bit retry, logic [BSALT_GEN_W-1:0] gen_now);
      bl_expect e;
      int set;
      int way;
      logic [31:0] now;
      bit gen_ok;
      plan_e outcome;
      bl_row_t row;

      e = new();
      set = int'(t.item.hash.bl_set);
      now = t.item.ctx.ms;
      gen_ok = t.item.ctx.bsalt_gen == gen_now;
      if (t.item.valid) begin
        case (t.item.ctx.kind)
          ITEM_INIT: begin
            if (t.item.ctx.scan_bl) begin
              rows[set] = '0;
            end
          end
          ITEM_HDR: begin
            e.key_listed = has_live_key(set, t.item.key, now);
            e.other_listed = has_live_key(int'(t.item.hash.bl_other_set), t.item.other_key, now);
            e.listed = e.key_listed || e.other_listed;
            outcome = plan(set, t.item.key, now, gen_ok, way);
            e.can_insert = outcome inside {PLAN_REFRESH, PLAN_FREE, PLAN_REPLACE};
            e.hdr_store = outcome == PLAN_FREE;
            if (insert_req) begin
              e.insert_done = e.can_insert;
              apply_insert(set, outcome, way, t.item.key, now + t.block_ms,
                           retry ? CAUSE_INS_RETRY : CAUSE_INS_CROSSING, retry, e);
            end
          end
          ITEM_SW: begin
            software(t, now, gen_ok, e);
          end
          ITEM_SCAN: begin
            if (t.item.ctx.scan_bl) begin
              row = fetch(set);
              for (int w = 0; w < BL_WAYS; w++) begin
                if (row[w].valid && !live(row[w].valid, row[w].expiry, now)) begin
                  e.records.push_back(
                      make_record(
                      REC_RELEASE, CAUSE_REL_EXPIRY, 2'(w), 16'(set), row[w].key, row[w].expiry));
                  row[w] = '0;
                  occupancy--;
                end
              end
              rows[set] = row;
            end
          end
          default: begin
          end
        endcase
      end
      e.occupancy = occupancy;
      return e;
    endfunction
  endclass
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
