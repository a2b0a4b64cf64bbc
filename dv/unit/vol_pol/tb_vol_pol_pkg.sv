package tb_vol_pol_pkg;
  import shm_vol_pkg::*;

  localparam int WIDE_W = TAT_W + 8;

  typedef logic [WIDE_W-1:0] wide_t;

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

  // what the unit must show for one item, at s8 and at s9
  class pol_expect;
    bit listed;
    pol_outcome_e outcome;
    bit exceed;
    bit profile_known;
    logic [PROFILE_W-1:0] profile;
    bit stored;
    record_t records[$];
    bit takes_estimate[$];
    bit sw_done;
    pol_resp_t sw_resp;
    bit refused;
    bit bucket_written;
    bit row_written;
    int unsigned occupancy;

    // classes for coverage
    bit refreshed;
    bit ovf_quiet;
    bit ovf_retired;

    function new();
      listed = 1'b0;
      outcome = POL_NONE;
      exceed = 1'b0;
      profile_known = 1'b0;
      profile = '0;
      stored = 1'b0;
      sw_done = 1'b0;
      sw_resp = '0;
      refused = 1'b0;
      bucket_written = 1'b0;
      row_written = 1'b0;
      occupancy = 0;
      refreshed = 1'b0;
      ovf_quiet = 1'b0;
      ovf_retired = 1'b0;
    endfunction
  endclass

  class pol_txn;
    item_t item;
    sw_cmd_t cmd;
    costs_t costs;
    logic [TOLERANCE_W-1:0] tolerance[PROFILES];
    logic [COST_W-1:0] cost[PROFILES];
    logic [HOLD_MS_BITS-1:0] hold_ms;
    logic [PROFILE_W-1:0] detect_profile;
    logic crossing;
    logic [COUNT_W-1:0] estimate;
    pol_expect result;

    // placement and hand-written expectations (-1 when not given)
    int unsigned gap;
    int unsigned ms_step;
    int unsigned epoch_step;
    bit gen_bump;
    bit crossing_forced;
    bit rates_forced;
    logic [RATE_MANT_W-1:0] forced_mant;
    logic [RATE_EXP_W-1:0] forced_exp;
    logic [TOLERANCE_W-1:0] forced_tolerance;
    string name;
    int exp_outcome;
    int exp_records;
    int exp_result;
    int exp_s4_listed;
    int exp_write;

    // early lookup as seen at s4
    bit s4_seen;
    bit s4_listed;
    bit change_ahead;

    function new();
      item  = '0;
      cmd   = '0;
      costs = '0;
      foreach (tolerance[p]) begin
        tolerance[p] = '0;
        cost[p] = '0;
      end
      hold_ms = 32'd1;
      detect_profile = '0;
      crossing = 1'b0;
      estimate = '0;
      result = null;
      gap = 0;
      ms_step = 0;
      epoch_step = 0;
      gen_bump = 1'b0;
      crossing_forced = 1'b0;
      rates_forced = 1'b0;
      forced_mant = '0;
      forced_exp = '0;
      forced_tolerance = '0;
      name = "";
      exp_outcome = -1;
      exp_records = -1;
      exp_result = -1;
      exp_s4_listed = -1;
      exp_write = -1;
      s4_seen = 1'b0;
      s4_listed = 1'b0;
      change_ahead = 1'b0;
    endfunction

    function bit is_kind(item_kind_e kind);
      return item.valid && (item.ctx.kind == kind);
    endfunction

    function bit is_pol_sw();
      return is_kind(ITEM_SW) &&
          (cmd.op == OP_POL_INSERT || cmd.op == OP_POL_DELETE || cmd.op == OP_POL_READ);
    endfunction

    function bit reads_row();
      return is_kind(ITEM_HDR) || is_pol_sw() || (is_kind(ITEM_SCAN) && item.ctx.scan_pol);
    endfunction
  endclass

  // sequential policer, one item at a time in pipeline order
  class pol_model;
    pol_row_t rows[int];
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

    static function bit live(pol_entry_t entry, logic [MS_BITS-1:0] ms);
      int signed ahead;
      ahead = $signed(entry.expiry - ms);
      return entry.valid && (entry.is_static || ahead > 0);
    endfunction

    // record word laid out bit by bit as in the interface document
    static function record_t make_record(rec_kind_e kind, logic [3:0] cause, int way, int set,
                                         logic [KEY_W-1:0] key, logic [PROFILE_W-1:0] profile,
                                         logic is_static, logic [31:0] value);
      logic [127:0] word;
      word = '0;
      word[3:0] = kind;
      word[7:4] = cause;
      word[9:8] = 2'(way);
      word[12:10] = profile;
      word[13] = is_static;
      word[23:16] = 8'(set);
      word[95:24] = key;
      word[127:96] = value;
      return record_t'(word);
    endfunction

    function pol_row_t fetch(int set);
      if (!rows.exists(set)) begin
        uninitialized_reads++;
        return '0;
      end
      return rows[set];
    endfunction

    function int live_way(int set, logic [KEY_W-1:0] key, logic [MS_BITS-1:0] ms);
      pol_row_t row;
      row = fetch(set);
      for (int w = 0; w < POL_WAYS; w++) begin
        if (row.way[w].key == key && live(row.way[w], ms)) begin
          return w;
        end
      end
      return -1;
    endfunction

    function int any_way(int set, logic [KEY_W-1:0] key);
      pol_row_t row;
      row = fetch(set);
      for (int w = 0; w < POL_WAYS; w++) begin
        if (row.way[w].valid && row.way[w].key == key) begin
          return w;
        end
      end
      return -1;
    endfunction

    // way for an insert, -1 when refused; release tells which release record goes first
    function int insert_way(pol_row_t row, logic [KEY_W-1:0] key, logic [MS_BITS-1:0] ms,
                            output int release_cause);
      release_cause = -1;
      for (int w = 0; w < POL_WAYS; w++) begin
        if (row.way[w].valid && row.way[w].key == key && !live(row.way[w], ms)) begin
          release_cause = int'(CAUSE_REL_REUSE);
          return w;
        end
      end
      for (int w = 0; w < POL_WAYS; w++) begin
        if (!row.way[w].valid) begin
          return w;
        end
      end
      for (int w = 0; w < POL_WAYS; w++) begin
        if (row.way[w].valid && !row.way[w].is_static && !live(row.way[w], ms)) begin
          release_cause = int'(CAUSE_REL_REPLACE);
          return w;
        end
      end
      return -1;
    endfunction

    // bucket test in the form max(tat, now) + cost <= now + tolerance
    static function bit conforms(logic [TAT_W-1:0] tat, logic [TAT_W-1:0] now, wide_t cost,
                                 logic [TOLERANCE_W-1:0] tolerance, output logic [TAT_W-1:0] next);
      wide_t base;
      wide_t bound;
      base  = (tat > now) ? wide_t'(tat) : wide_t'(now);
      bound = wide_t'(now) + (wide_t'(tolerance) << TAT_FRAC);
      next  = TAT_W'(base + cost);
      return (cost <= (wide_t'(tolerance) << TAT_FRAC)) && (base + cost <= bound);
    endfunction

    function void release_record(pol_expect e, logic [3:0] cause, int way, int set,
                                 pol_entry_t old);
      e.records.push_back(
          make_record(REC_RELEASE, cause, way, set, old.key, old.profile, old.is_static, old.expiry
          ));
      e.takes_estimate.push_back(1'b0);
    endfunction

    function void header(pol_txn t, logic [PSALT_GEN_W-1:0] gen_now, pol_expect e);
      int set;
      int way;
      int cause;
      pol_row_t row;
      logic [MS_BITS-1:0] ms;
      logic [TAT_W-1:0] now;
      logic [TAT_W-1:0] next;
      pol_entry_t entry;
      logic [PROFILE_W-1:0] profile;
      logic [MS_BITS-1:0] left;

      set = int'(t.item.hash.pol_set);
      row = fetch(set);
      ms = t.item.ctx.ms;
      now = {t.item.ctx.now, 8'h00};
      way = live_way(set, t.item.key, ms);
      e.listed = way >= 0;

      if (e.listed) begin
        entry = row.way[way];
        profile = entry.profile;
        e.profile_known = 1'b1;
        e.profile = profile;
        if (conforms(
                entry.tat, now, wide_t'(t.cost[int'(profile)]), t.tolerance[int'(profile)], next
            )) begin
          e.outcome = POL_CONFORM;
          row.way[way].tat = next;
          e.bucket_written = 1'b1;
          e.row_written = 1'b1;
        end else begin
          e.outcome = POL_EXCEED;
          e.exceed = 1'b1;
          left = entry.expiry - ms;
          if (!entry.is_static && (33'(left) * 2 < 33'(t.hold_ms))) begin
            row.way[way].expiry = ms + t.hold_ms;
            e.row_written = 1'b1;
            e.refreshed = 1'b1;
          end
        end
        rows[set] = row;
        return;
      end

      if (!t.crossing) begin
        e.outcome = POL_NOT_LISTED;
        return;
      end

      profile = t.detect_profile;
      way = insert_way(row, t.item.key, ms, cause);
      if (t.item.ctx.psalt_gen != gen_now || way < 0) begin
        e.outcome = POL_REFUSED;
        e.refused = 1'b1;
        if (t.item.ctx.psalt_gen != gen_now) begin
          e.records.push_back(
              make_record(REC_OVERFLOW, CAUSE_OVF_STALE, 0, set, t.item.key, profile, 1'b0, '0));
          e.takes_estimate.push_back(1'b1);
        end else if (row.ovf.valid && row.ovf.stamp == t.item.ctx.epoch) begin
          e.ovf_quiet = 1'b1;
        end else begin
          e.records.push_back(make_record(
                              REC_OVERFLOW, CAUSE_OVF_FULL, 0, set, t.item.key, profile, 1'b0, '0));
          e.takes_estimate.push_back(1'b1);
          row.ovf.valid = 1'b1;
          row.ovf.stamp = t.item.ctx.epoch;
          e.row_written = 1'b1;
          rows[set] = row;
        end
        return;
      end

      if (cause >= 0) begin
        release_record(e, 4'(cause), way, set, row.way[way]);
      end else begin
        occupancy++;
      end
      e.records.push_back(make_record(
                          REC_INSERT, CAUSE_INS_DETECTED, way, set, t.item.key, profile, 1'b0, '0));
      e.takes_estimate.push_back(1'b1);
      e.stored = 1'b1;
      e.outcome = POL_DETECTED;
      e.profile_known = 1'b1;
      e.profile = profile;
      entry = '0;
      entry.valid = 1'b1;
      entry.key = t.item.key;
      entry.profile = profile;
      entry.expiry = ms + t.hold_ms;
      entry.tat = now;
      if (conforms(
              entry.tat, now, wide_t'(t.cost[int'(profile)]), t.tolerance[int'(profile)], next
          )) begin
        entry.tat = next;
      end else begin
        e.exceed = 1'b1;
      end
      row.way[way] = entry;
      rows[set] = row;
      e.bucket_written = 1'b1;
      e.row_written = 1'b1;
    endfunction

    function void software(pol_txn t, logic [PSALT_GEN_W-1:0] gen_now, pol_expect e);
      int set;
      int way;
      int cause;
      pol_row_t row;
      logic [MS_BITS-1:0] ms;
      logic [HOLD_MS_BITS-1:0] hold;
      pol_entry_t entry;

      set = int'(t.item.hash.pol_set);
      ms = t.item.ctx.ms;
      e.sw_done = t.is_pol_sw();
      if (!e.sw_done) begin
        return;
      end
      row = fetch(set);
      e.sw_resp = '0;
      e.sw_resp.set = 8'(set);
      hold = (t.cmd.hold_ms != 0) ? t.cmd.hold_ms : t.hold_ms;

      case (t.cmd.op)
        OP_POL_INSERT: begin
          way = live_way(set, t.item.key, ms);
          if (way >= 0) begin
            row.way[way].is_static = t.cmd.is_static;
            row.way[way].profile = t.cmd.profile;
            row.way[way].expiry = ms + hold;
            rows[set] = row;
            e.row_written = 1'b1;
            e.sw_resp.result = RES_UPDATED;
            e.sw_resp.way = 2'(way);
            e.sw_resp.valid = 1'b1;
            e.sw_resp.is_static = t.cmd.is_static;
            e.sw_resp.profile = t.cmd.profile;
            e.sw_resp.expiry = ms + hold;
            e.sw_resp.tat = row.way[way].tat;
            return;
          end
          if (t.item.ctx.psalt_gen != gen_now) begin
            e.sw_resp.result = RES_STALE;
            return;
          end
          way = insert_way(row, t.item.key, ms, cause);
          if (way < 0) begin
            e.sw_resp.result = RES_FULL;
            e.refused = 1'b1;
            return;
          end
          if (cause >= 0) begin
            release_record(e, 4'(cause), way, set, row.way[way]);
          end else begin
            occupancy++;
          end
          entry = '0;
          entry.valid = 1'b1;
          entry.is_static = t.cmd.is_static;
          entry.key = t.item.key;
          entry.profile = t.cmd.profile;
          entry.expiry = ms + hold;
          entry.tat = {t.item.ctx.now, 8'h00};
          row.way[way] = entry;
          rows[set] = row;
          e.records.push_back(make_record(
                              REC_INSERT,
                              CAUSE_INS_SOFTWARE,
                              way,
                              set,
                              t.item.key,
                              entry.profile,
                              entry.is_static,
                              '0
                              ));
          e.takes_estimate.push_back(1'b0);
          e.stored = 1'b1;
          e.bucket_written = 1'b1;
          e.row_written = 1'b1;
          e.sw_resp.result = RES_OK;
          e.sw_resp.way = 2'(way);
          e.sw_resp.valid = 1'b1;
          e.sw_resp.is_static = entry.is_static;
          e.sw_resp.profile = entry.profile;
          e.sw_resp.expiry = entry.expiry;
          e.sw_resp.tat = entry.tat;
        end
        default: begin
          way = any_way(set, t.item.key);
          if (way < 0) begin
            e.sw_resp.result = RES_NOT_FOUND;
            return;
          end
          entry = row.way[way];
          e.sw_resp.result = RES_OK;
          e.sw_resp.way = 2'(way);
          e.sw_resp.valid = 1'b1;
          e.sw_resp.is_static = entry.is_static;
          e.sw_resp.profile = entry.profile;
          e.sw_resp.expiry = entry.expiry;
          e.sw_resp.tat = entry.tat;
          if (t.cmd.op == OP_POL_DELETE) begin
            release_record(e, CAUSE_REL_DELETE, way, set, entry);
            row.way[way] = '0;
            rows[set] = row;
            occupancy--;
            e.row_written = 1'b1;
          end
        end
      endcase
    endfunction

    function void scan(pol_txn t, pol_expect e);
      int set;
      pol_row_t row;
      logic [STAMP_BITS-1:0] age;

      set = int'(t.item.hash.pol_set);
      row = fetch(set);
      for (int w = 0; w < POL_WAYS; w++) begin
        if (row.way[w].valid && !row.way[w].is_static && !live(row.way[w], t.item.ctx.ms)) begin
          release_record(e, CAUSE_REL_EXPIRY, w, set, row.way[w]);
          row.way[w] = '0;
          occupancy--;
          e.row_written = 1'b1;
        end
      end
      age = t.item.ctx.epoch - row.ovf.stamp;
      if (row.ovf.valid && age >= 7'd64) begin
        row.ovf = '0;
        e.row_written = 1'b1;
        e.ovf_retired = 1'b1;
      end
      rows[set] = row;
    endfunction

    // one item at s8
    function pol_expect step(pol_txn t, logic [PSALT_GEN_W-1:0] gen_now);
      pol_expect e;
      e = new();
      if (t.item.valid) begin
        case (t.item.ctx.kind)
          ITEM_HDR: header(t, gen_now, e);
          ITEM_SW:  software(t, gen_now, e);
          ITEM_SCAN: begin
            if (t.item.ctx.scan_pol) begin
              scan(t, e);
            end
          end
          ITEM_INIT: begin
            if (int'(t.item.ctx.maint_index) < POL_SETS) begin
              rows[int'(t.item.ctx.maint_index)] = '0;
              e.row_written = 1'b1;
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
