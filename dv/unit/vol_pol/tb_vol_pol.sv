module tb_vol_pol;
  import shm_vol_pkg::*;
  import tb_vol_pol_pkg::*;

  localparam int STAGES = 11;
  localparam int SW_LAST = 9;
  localparam int FAIL_SHOW = 40;
  localparam int DIRECTED_KEYS = 8;
  localparam int DISTANCES = 7;
  localparam int HALF_PERIOD = 5;

  logic clk;
  logic rst_n;
  item_t s3;
  item_t s4;
  item_t s5;
  item_t s6;
  item_t s7;
  item_t s8;
  costs_t s8_costs;
  logic [HOLD_MS_BITS-1:0] s8_hold_ms;
  logic [PROFILE_W-1:0] s8_detect_profile;
  sw_cmd_t sw_cmd;
  logic [PSALT_GEN_W-1:0] psalt_gen;
  logic s8_cross;
  logic [COUNT_W-1:0] s9_estimate;
  logic s4_listed;
  logic s8_listed;
  pol_outcome_e s8_outcome;
  logic [PROFILE_W-1:0] s8_profile;
  logic s8_exceed;
  record_t [RECS_PER_ITEM-1:0] s9_rec;
  logic [RECS_PER_ITEM-1:0] s9_rec_valid;
  logic s9_sw_done;
  pol_resp_t s9_sw_resp;
  logic [POL_OCC_W-1:0] occupancy;
  logic s8_store;
  logic s9_refuse;
  logic s9_bucket_write;
  logic s9_write;

  shm_vol_pol u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_s3               (s3),
      .i_s4               (s4),
      .i_s5               (s5),
      .i_s6               (s6),
      .i_s7               (s7),
      .i_s8               (s8),
      .i_s8_costs         (s8_costs),
      .i_s8_hold_ms       (s8_hold_ms),
      .i_s8_detect_profile(s8_detect_profile),
      .i_sw_cmd           (sw_cmd),
      .i_psalt_gen        (psalt_gen),
      .i_s8_cross         (s8_cross),
      .i_s9_estimate      (s9_estimate),
      .o_s4_listed        (s4_listed),
      .o_s8_listed        (s8_listed),
      .o_s8_outcome       (s8_outcome),
      .o_s8_profile       (s8_profile),
      .o_s8_exceed        (s8_exceed),
      .o_s9_rec           (s9_rec),
      .o_s9_rec_valid     (s9_rec_valid),
      .o_s9_sw_done       (s9_sw_done),
      .o_s9_sw_resp       (s9_sw_resp),
      .o_occupancy        (occupancy),
      .o_s8_store         (s8_store),
      .o_s9_refuse        (s9_refuse),
      .o_s9_bucket_write  (s9_bucket_write),
      .o_s9_write         (s9_write)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  tb_rng rng;
  pol_model model;
  pol_txn pipe[STAGES];
  pol_txn directed[$];

  int unsigned seed;
  int unsigned cycles;
  longint unsigned cycle_count;
  longint unsigned watchdog_limit;
  int unsigned passed;
  int unsigned failed;
  bit in_reset;

  // s0 context
  logic [MS_BITS-1:0] ms_now;
  logic [TIME_BITS-1:0] ns_now;
  logic [STAMP_BITS-1:0] epoch_now;
  logic [PSALT_GEN_W-1:0] gen_now;
  bit gen_bump_pending;
  logic [SEQ_W-1:0] seq_next;

  // profiles in force at s0
  logic [RATE_MANT_W-1:0] rate_mant[PROFILES];
  logic [RATE_EXP_W-1:0] rate_exp[PROFILES];
  logic [TOLERANCE_W-1:0] tolerance[PROFILES];

  // stimulus shape
  int unsigned bubble_percent;
  int unsigned cross_percent;
  int unsigned pool_size;
  logic [KEY_W-1:0] pool_key[$];
  int unsigned pool_set[$];
  logic [KEY_W-1:0] last_key;
  int unsigned last_set;
  logic [KEY_W-1:0] directed_key[DIRECTED_KEYS];
  int unsigned directed_set;

  // coverage
  int unsigned cover_distance[DISTANCES+1];
  int unsigned cover_outcome[6];
  int unsigned cover_sw_result[5];
  int unsigned cover_cause[4][4];
  int unsigned cover_bypass;
  int unsigned cover_change_exempt;
  int unsigned cover_refresh;
  int unsigned cover_ovf_quiet;
  int unsigned cover_ovf_retired;
  int unsigned cover_scan_multi;
  int unsigned cover_detected_exceed;
  int unsigned cover_static_hit;
  int unsigned cover_no_fit;

  // checks
  function automatic void pass_check();
    passed++;
  endfunction

  function automatic void fail_check(string message);
    failed++;
    if (failed <= FAIL_SHOW) begin
      $display("FAIL cycle %0d: %s", cycle_count, message);
    end
  endfunction

  function automatic string describe(pol_txn t);
    if (t == null) begin
      return "bubble";
    end
    return $sformatf(
        "%s kind %0d key %h set %0d ms %h now %h epoch %0d gen %0d op %0d crossing %0b",
        t.name,
        t.item.ctx.kind,
        t.item.key,
        t.item.hash.pol_set,
        t.item.ctx.ms,
        t.item.ctx.now,
        t.item.ctx.epoch,
        t.item.ctx.psalt_gen,
        t.cmd.op,
        t.crossing
    );
  endfunction

  // item builders
  function automatic logic [POL_SET_W-1:0] set_index(int unsigned set);
    if (set >= POL_SETS) begin
      fail_check($sformatf("testbench made set %0d", set));
    end
    return POL_SET_W'(set);
  endfunction

  function automatic logic [HOLD_MS_BITS-1:0] random_hold();
    int unsigned pick;
    pick = rng.below(1000);
    if (pick < 5) begin
      return 32'h7FFF_FFFF;
    end else if (pick < 450) begin
      return 32'(1 + rng.below(8));
    end else if (pick < 900) begin
      return 32'(9 + rng.below(32));
    end
    return 32'(41 + rng.below(200));
  endfunction

  // fields the unit must ignore are noise
  function automatic pol_txn new_item(item_kind_e kind);
    pol_txn t;
    t = new();
    t.item.valid = 1'b1;
    t.item.ctx.kind = kind;
    t.item.ctx.bank = rng.percent(50);
    t.item.ctx.wsalt_sel = rng.percent(50);
    t.item.ctx.sweep_pos = CMS_IDX_W'(rng.next());
    t.item.ctx.cur_pass_old = rng.percent(10);
    t.item.ctx.prev_pass_old = rng.percent(10);
    t.item.ctx.scan_pol = rng.percent(50);
    t.item.ctx.maint_index = CMS_IDX_W'(rng.next());
    t.item.ctx.maint_set = POL_SET_W'(rng.below(POL_SETS));
    t.item.incr = INCR_W'(rng.next());
    t.item.len = LEN_W'(rng.next());
    t.item.cms_read = rng.percent(50);
    for (int r = 0; r < CMS_ROWS; r++) begin
      t.item.hash.row_index[r] = CMS_IDX_W'(rng.next());
    end
    t.item.hash.pol_set = set_index(rng.below(POL_SETS));
    t.item.key = {8'(rng.next()), 64'(rng.next())};
    t.hold_ms = random_hold();
    t.detect_profile = PROFILE_W'(rng.below(PROFILES));
    return t;
  endfunction

  function automatic logic [LEN_W-1:0] random_length();
    int unsigned pick;
    pick = rng.below(100);
    if (pick < 3) begin
      return '0;
    end else if (pick < 40) begin
      return LEN_W'(64);
    end else if (pick < 70) begin
      return LEN_W'(1500);
    end else if (pick < 98) begin
      return LEN_W'(64 + rng.below(1437));
    end
    return LEN_W'(9000 + rng.below(56536));
  endfunction

  function automatic pol_txn make_header(logic [KEY_W-1:0] key, int unsigned set);
    pol_txn t;
    t = new_item(ITEM_HDR);
    t.name = "header";
    t.item.key = key;
    t.item.hash.pol_set = set_index(set);
    t.item.len = random_length();
    return t;
  endfunction

  function automatic pol_txn make_sw(sw_op_e op, logic [KEY_W-1:0] key, int unsigned set);
    pol_txn t;
    t = new_item(ITEM_SW);
    t.name = "software";
    t.item.key = key;
    t.item.hash.pol_set = set_index(set);
    t.cmd.op = op;
    t.cmd.key = key;
    t.cmd.profile = PROFILE_W'(rng.below(PROFILES));
    t.cmd.is_static = rng.percent(15);
    t.cmd.hold_ms = rng.percent(40) ? '0 : random_hold();
    return t;
  endfunction

  function automatic pol_txn make_scan(int unsigned set, bit with_pol);
    pol_txn t;
    t = new_item(ITEM_SCAN);
    t.name = "scan";
    t.item.ctx.scan_pol = with_pol;
    t.item.ctx.maint_set = set_index(set);
    t.item.hash.pol_set = set_index(set);
    return t;
  endfunction

  function automatic pol_txn make_init(int unsigned index);
    pol_txn t;
    t = new_item(ITEM_INIT);
    t.name = "init";
    t.item.ctx.maint_index = CMS_IDX_W'(index);
    t.item.ctx.maint_set = set_index(index % POL_SETS);
    t.item.hash.pol_set = t.item.ctx.maint_set;
    return t;
  endfunction

  // random stimulus
  function automatic pol_txn random_header();
    int unsigned index;
    if (last_key == '0 || !rng.percent(45)) begin
      if (rng.percent(3)) begin
        last_key = {8'(rng.next()), 64'(rng.next())};
        last_set = rng.below(POL_SETS);
      end else begin
        index = rng.below(pool_size);
        last_key = pool_key[index];
        last_set = pool_set[index];
      end
    end
    return make_header(last_key, last_set);
  endfunction

  function automatic pol_txn random_sw();
    int unsigned pick;
    int unsigned index;
    sw_op_e op;
    pick = rng.below(100);
    if (pick < 40) begin
      op = OP_POL_INSERT;
    end else if (pick < 65) begin
      op = OP_POL_DELETE;
    end else if (pick < 90) begin
      op = OP_POL_READ;
    end else begin
      op = OP_CMS_READ;
    end
    index = rng.below(pool_size);
    if (rng.percent(90)) begin
      return make_sw(op, pool_key[index], pool_set[index]);
    end
    return make_sw(op, {8'(rng.next()), 64'(rng.next())}, rng.below(POL_SETS));
  endfunction

  function automatic pol_txn random_scan();
    int unsigned set;
    if (rng.percent(85)) begin
      set = pool_set[rng.below(pool_size)];
    end else begin
      set = rng.below(POL_SETS);
    end
    return make_scan(set, rng.percent(85));
  endfunction

  function automatic bit sw_busy();
    for (int k = 0; k < SW_LAST; k++) begin
      if (pipe[k] != null && pipe[k].is_kind(ITEM_SW)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic pol_txn random_item();
    int unsigned pick;
    if (rng.percent(2)) begin
      bubble_percent = rng.percent(50) ? 0 : 10 + rng.below(50);
    end
    if (rng.percent(1)) begin
      cross_percent = 5 + rng.below(50);
    end
    if (rng.percent(bubble_percent)) begin
      return null;
    end
    pick = rng.below(100);
    if (pick < 9 && !sw_busy()) begin
      return random_sw();
    end else if (pick < 20) begin
      return random_scan();
    end
    return random_header();
  endfunction

  function automatic pol_txn next_directed();
    pol_txn t;
    if (directed.size() == 0) begin
      return null;
    end
    t = directed[0];
    if (t.gap > 0) begin
      t.gap--;
      return null;
    end
    if (t.is_kind(ITEM_SW) && sw_busy()) begin
      return null;
    end
    return directed.pop_front();
  endfunction

  // bucket figures of every profile, as the cost unit gives them at s8
  function automatic void figures(pol_txn t);
    logic [TAT_W-1:0] now;
    logic [TAT_W+LEN_W+RATE_MANT_W+32-1:0] product;
    logic [TAT_W-1:0] tolerance_frac;
    now = {t.item.ctx.now, 8'h00};
    for (int p = 0; p < PROFILES; p++) begin
      if (!t.rates_forced) begin
        t.forced_mant = rate_mant[p];
        t.forced_exp = rate_exp[p];
        t.forced_tolerance = tolerance[p];
      end
      product = (TAT_W + LEN_W + RATE_MANT_W + 32)'(t.item.len) * t.forced_mant;
      product = product << t.forced_exp;
      t.cost[p] = COST_W'(product >> (RATE_FRAC - TAT_FRAC));
      t.tolerance[p] = t.forced_tolerance;
      tolerance_frac = TAT_W'(t.forced_tolerance) << TAT_FRAC;
      t.costs[p].cost = t.cost[p];
      t.costs[p].fits = TAT_W'(t.cost[p]) <= tolerance_frac;
      t.costs[p].limit = now + tolerance_frac - TAT_W'(t.cost[p]);
      t.costs[p].now_plus_cost = now + TAT_W'(t.cost[p]);
    end
  endfunction

  function automatic void random_profile(int p);
    int unsigned pick;
    rate_mant[p] = RATE_MANT_W'(1 + rng.below(4095));
    rate_exp[p] = RATE_EXP_W'(rng.below(6));
    pick = rng.below(100);
    if (pick < 10) begin
      tolerance[p] = TOLERANCE_W'(1 + rng.below(200));
    end else if (pick < 90) begin
      tolerance[p] = TOLERANCE_W'(500 + rng.below(20000));
    end else if (pick < 98) begin
      tolerance[p] = TOLERANCE_W'(100_000 + rng.below(10_000_000));
    end else begin
      tolerance[p] = 32'hFFFF_FFFF;
    end
  endfunction

  function automatic void accept(pol_txn t);
    ms_now += t.ms_step;
    epoch_now += STAMP_BITS'(t.epoch_step);
    t.item.ctx.ms = ms_now;
    t.item.ctx.now = ns_now;
    t.item.ctx.epoch = epoch_now;
    t.item.ctx.psalt_gen = gen_now;
    if (t.is_kind(ITEM_HDR)) begin
      t.item.ctx.seq = seq_next;
      seq_next++;
      if (!t.crossing_forced) begin
        t.crossing = rng.percent(cross_percent);
      end
    end else begin
      t.crossing = rng.percent(30);
    end
    t.estimate = COUNT_W'(rng.next());
    if (t.gen_bump) begin
      gen_bump_pending = 1'b1;
    end
    figures(t);
  endfunction

  function automatic item_t item_of(pol_txn t);
    return (t == null) ? item_t'('0) : t.item;
  endfunction

  task automatic drive();
    pol_txn sw;
    s3 = item_of(pipe[3]);
    s4 = item_of(pipe[4]);
    s5 = item_of(pipe[5]);
    s6 = item_of(pipe[6]);
    s7 = item_of(pipe[7]);
    s8 = item_of(pipe[8]);
    if (pipe[8] != null) begin
      s8_costs = pipe[8].costs;
      s8_hold_ms = pipe[8].hold_ms;
      s8_detect_profile = pipe[8].detect_profile;
      s8_cross = pipe[8].crossing;
    end else begin
      s8_costs = costs_t'({($bits(costs_t) + 63) / 64{rng.next()}});
      s8_hold_ms = 32'(rng.next());
      s8_detect_profile = PROFILE_W'(rng.below(PROFILES));
      s8_cross = rng.percent(50);
    end
    s9_estimate = (pipe[9] != null) ? pipe[9].estimate : COUNT_W'(rng.next());
    sw = null;
    for (int k = 0; k <= SW_LAST; k++) begin
      if (pipe[k] != null && pipe[k].is_kind(ITEM_SW)) begin
        sw = pipe[k];
      end
    end
    if (sw != null) begin
      sw_cmd = sw.cmd;
    end else begin
      sw_cmd.op = sw_op_e'(rng.below(8));
      sw_cmd.key = {8'(rng.next()), 64'(rng.next())};
      sw_cmd.hold_ms = 32'(rng.next());
      sw_cmd.profile = PROFILE_W'(rng.next());
      sw_cmd.is_static = rng.percent(50);
    end
    psalt_gen = gen_now;
  endtask

  // registered outputs of the item at s9
  function automatic void check_s9(pol_txn t);
    pol_expect e;
    int unsigned count;
    record_t want;
    bit good;
    string why;
    e = (t == null) ? null : t.result;
    good = 1'b1;
    why = "";
    count = (e == null) ? 0 : e.records.size();
    for (int i = 0; i < RECS_PER_ITEM; i++) begin
      if (s9_rec_valid[i] != (i < count)) begin
        good = 1'b0;
        why  = {why, $sformatf(" rec_valid[%0d]=%0b", i, s9_rec_valid[i])};
      end else if (i < count) begin
        want = e.records[i];
        if (e.takes_estimate[i]) begin
          want.value = 32'(t.estimate);
        end
        if (s9_rec[i] !== want) begin
          good = 1'b0;
          why  = {why, $sformatf(" rec[%0d]=%h expected %h", i, s9_rec[i], want)};
        end
      end
    end
    if (count > RECS_PER_ITEM) begin
      good = 1'b0;
      why  = {why, $sformatf(" model made %0d records", count)};
    end
    if (s9_sw_done !== ((e != null) && e.sw_done)) begin
      good = 1'b0;
      why  = {why, $sformatf(" sw_done=%0b", s9_sw_done)};
    end else if (s9_sw_done && s9_sw_resp !== e.sw_resp) begin
      good = 1'b0;
      why  = {why, $sformatf(" sw_resp=%h expected %h", s9_sw_resp, e.sw_resp)};
    end
    if (s9_refuse !== ((e != null) && e.refused)) begin
      good = 1'b0;
      why  = {why, $sformatf(" refuse=%0b", s9_refuse)};
    end
    if (s9_bucket_write !== ((e != null) && e.bucket_written)) begin
      good = 1'b0;
      why  = {why, $sformatf(" bucket_write=%0b", s9_bucket_write)};
    end
    if (s9_write !== ((e != null) && e.row_written)) begin
      good = 1'b0;
      why  = {why, $sformatf(" write=%0b", s9_write)};
    end
    if (e != null && 32'(occupancy) != e.occupancy) begin
      good = 1'b0;
      why  = {why, $sformatf(" occupancy=%0d expected %0d", occupancy, e.occupancy)};
    end
    if (good) begin
      pass_check();
    end else begin
      fail_check({"s9 ", describe(t), ":", why});
    end
  endfunction

  function automatic void check_directed(pol_txn t, pol_expect e);
    string why;
    why = "";
    if (t.exp_outcome >= 0 && int'(e.outcome) != t.exp_outcome) begin
      why = {why, $sformatf(" outcome %0d", e.outcome)};
    end
    if (t.exp_records >= 0 && e.records.size() != t.exp_records) begin
      why = {why, $sformatf(" %0d records", e.records.size())};
    end
    if (t.exp_result >= 0 && (!e.sw_done || int'(e.sw_resp.result) != t.exp_result)) begin
      why = {why, $sformatf(" result %0d", e.sw_resp.result)};
    end
    if (t.exp_s4_listed >= 0 && t.s4_listed != t.exp_s4_listed[0]) begin
      why = {why, $sformatf(" s4 listed %0b", t.s4_listed)};
    end
    if (t.exp_write >= 0 && e.row_written != t.exp_write[0]) begin
      why = {why, $sformatf(" write %0b", e.row_written)};
    end
    if (t.exp_outcome >= 0 || t.exp_records >= 0 || t.exp_result >= 0 || t.exp_s4_listed >= 0 ||
        t.exp_write >= 0) begin
      if (why == "") begin
        pass_check();
      end else begin
        fail_check({"directed ", describe(t), ", model gives", why});
      end
    end
  endfunction

  function automatic void count_cover(pol_txn t, pol_expect e);
    int unsigned releases;
    releases = 0;
    foreach (e.records[i]) begin
      cover_cause[int'(e.records[i].kind)][int'(e.records[i].cause)]++;
      if (e.records[i].kind == REC_RELEASE) begin
        releases++;
      end
    end
    if (t.is_kind(ITEM_SCAN) && releases >= 2) begin
      cover_scan_multi++;
    end
    if (t.is_kind(ITEM_HDR)) begin
      cover_outcome[int'(e.outcome)]++;
      if (e.outcome == POL_DETECTED && e.exceed) begin
        cover_detected_exceed++;
      end
      if (e.listed && !t.costs[int'(e.profile)].fits) begin
        cover_no_fit++;
      end
    end
    if (e.sw_done) begin
      cover_sw_result[int'(e.sw_resp.result)]++;
    end
    if (e.refreshed) begin
      cover_refresh++;
    end
    if (e.ovf_quiet) begin
      cover_ovf_quiet++;
    end
    if (e.ovf_retired) begin
      cover_ovf_retired++;
    end

  endfunction

  // the items that left s8 are kept for the distance count
  pol_txn retired[$];

  function automatic pol_txn ahead(int distance);
    int index;
    if (8 + distance < STAGES) begin
      return pipe[8+distance];
    end
    index = int'(retired.size()) - (8 + distance - STAGES + 1);
    return (index >= 0) ? retired[index] : null;
  endfunction

  function automatic void count_distance(pol_txn t);
    pol_txn older;
    if (!t.reads_row()) begin
      return;
    end
    for (int d = 1; d <= DISTANCES; d++) begin
      older = ahead(d);
      if (older != null && older.result != null && older.result.row_written &&
          older.item.hash.pol_set == t.item.hash.pol_set) begin
        cover_distance[d]++;
        return;
      end
    end
  endfunction

  // combinational outputs and the model step
  task automatic check_comb();
    pol_txn t;
    pol_expect e;
    string why;
    bit expect_s4;

    t = pipe[4];
    if (t != null && t.is_kind(ITEM_HDR)) begin
      // the model holds every item five or more ahead, which is what the lookup sees
      expect_s4   = model.live_way(int'(t.item.hash.pol_set), t.item.key, t.item.ctx.ms) >= 0;
      t.s4_seen   = 1'b1;
      t.s4_listed = s4_listed;
      if (s4_listed !== expect_s4) begin
        fail_check($sformatf("s4 listed=%0b for %s", s4_listed, describe(t)));
      end else begin
        pass_check();
      end
      t.change_ahead = 1'b0;
      for (int k = 5; k <= 8; k++) begin
        if (pipe[k] != null && pipe[k].is_kind(
                ITEM_SW
            ) && (pipe[k].cmd.op == OP_POL_INSERT || pipe[k].cmd.op == OP_POL_DELETE)) begin
          t.change_ahead = 1'b1;
        end
      end
    end else if (s4_listed !== 1'b0) begin
      fail_check({"s4 listed for ", describe(t)});
    end

    t = pipe[8];
    if (t == null) begin
      if (s8_listed !== 1'b0 || s8_outcome !== POL_NONE || s8_exceed !== 1'b0 ||
          s8_store !== 1'b0) begin
        fail_check("s8 outputs raised for a bubble");
      end
      return;
    end

    e = model.step(t, gen_now);
    t.result = e;
    why = "";
    if (s8_listed !== e.listed) begin
      why = {why, $sformatf(" listed=%0b", s8_listed)};
    end
    if (s8_outcome !== e.outcome) begin
      why = {why, $sformatf(" outcome=%0d expected %0d", s8_outcome, e.outcome)};
    end
    if (s8_exceed !== e.exceed) begin
      why = {why, $sformatf(" exceed=%0b", s8_exceed)};
    end
    if (e.profile_known && s8_profile !== e.profile) begin
      why = {why, $sformatf(" profile=%0d expected %0d", s8_profile, e.profile)};
    end
    if (s8_store !== e.stored) begin
      why = {why, $sformatf(" store=%0b", s8_store)};
    end
    if (t.is_kind(ITEM_HDR) && t.s4_listed && !e.listed && !t.change_ahead) begin
      why = {why, " s4 claimed a live entry that s8 does not hold"};
    end
    if (why == "") begin
      pass_check();
    end else begin
      fail_check({"s8 ", describe(t), ":", why});
    end

    if (t.is_kind(ITEM_HDR) && t.s4_seen && !t.s4_listed && e.listed) begin
      cover_bypass++;
    end
    if (t.is_kind(ITEM_HDR) && t.s4_listed && !e.listed) begin
      cover_change_exempt++;
    end
    if (t.is_kind(ITEM_HDR) && e.listed) begin
      if (model.rows[int'(t.item.hash.pol_set)].way[model.live_way(
              int'(t.item.hash.pol_set), t.item.key, t.item.ctx.ms
          )].is_static) begin
        cover_static_hit++;
      end
    end
    check_directed(t, e);
    count_cover(t, e);
    count_distance(t);
  endtask

  // one clock: shift, drive, registered checks of s9, then s4 and s8
  task automatic tick(pol_txn incoming);
    @(negedge clk);
    cycle_count++;
    if (gen_bump_pending) begin
      gen_now++;
      gen_bump_pending = 1'b0;
    end
    if (pipe[STAGES-1] != null) begin
      retired.push_back(pipe[STAGES-1]);
      if (retired.size() > DISTANCES) begin
        void'(retired.pop_front());
      end
    end
    for (int k = STAGES - 1; k > 0; k--) begin
      pipe[k] = pipe[k-1];
    end
    if (incoming != null) begin
      accept(incoming);
    end
    pipe[0] = incoming;
    drive();
    #1;
    if (!in_reset) begin
      check_s9(pipe[9]);
      check_comb();
    end
  endtask

  // time moves between items: nanoseconds every cycle, milliseconds and windows now and then
  function automatic void advance_time();
    int unsigned pick;
    pick = rng.below(1000);
    if (pick < 850) begin
      ns_now += 64'd3;
    end else if (pick < 990) begin
      ns_now += 64'(rng.below(20_000));
    end else begin
      ns_now += 64'(rng.below(2_000_000));
    end
    if (rng.percent(10)) begin
      ms_now++;
      if (rng.percent(20)) begin
        epoch_now += rng.percent(10) ? STAMP_BITS'(20 + rng.below(40)) : STAMP_BITS'(1);
      end
    end
    if (rng.percent(1) && rng.percent(20)) begin
      gen_bump_pending = 1'b1;
    end
    if (rng.percent(1)) begin
      random_profile(rng.below(PROFILES));
    end
  endfunction

  task automatic apply_reset(int unsigned length);
    in_reset = 1'b1;
    rst_n = 1'b0;
    for (int k = 0; k < STAGES; k++) begin
      pipe[k] = null;
    end
    retired.delete();
    for (int unsigned i = 0; i < length; i++) begin
      tick(null);
      if (i > 0) begin
        if (s9_rec_valid !== '0 || s9_sw_done !== 1'b0 || occupancy !== '0 ||
            s9_refuse !== 1'b0 || s9_write !== 1'b0) begin
          fail_check("outputs not cleared in reset");
        end else begin
          pass_check();
        end
      end
    end
    model.clear();
    gen_bump_pending = 1'b0;
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic drain();
    for (int k = 0; k < STAGES + 2; k++) begin
      tick(null);
    end
  endtask

  // every set is written once, and indexes past the policer sets write nothing
  task automatic initialize();
    int unsigned count;
    count = (CMS_DEPTH > POL_SETS) ? POL_SETS + 3 : POL_SETS;
    for (int unsigned i = 0; i < count; i++) begin
      tick(make_init(i));
    end
    drain();
  endtask

  task automatic run_directed();
    while (directed.size() > 0) begin
      tick(next_directed());
    end
    drain();
  endtask

  task automatic run_random(int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      advance_time();
      tick(random_item());
    end
  endtask

  // every entry the model holds and every pool key is read back
  task automatic read_back();
    pol_txn t;
    logic [KEY_W-1:0] keys[$];
    int unsigned sets[$];
    pol_row_t row;
    foreach (model.rows[set]) begin
      row = model.rows[set];
      for (int w = 0; w < POL_WAYS; w++) begin
        if (row.way[w].valid) begin
          keys.push_back(row.way[w].key);
          sets.push_back(set);
        end
      end
    end
    for (int i = 0; i < pool_size; i++) begin
      keys.push_back(pool_key[i]);
      sets.push_back(pool_set[i]);
    end
    for (int i = 0; i < keys.size(); i++) begin
      t = make_sw(OP_POL_READ, keys[i], sets[i]);
      t.name = "read back";
      while (sw_busy()) begin
        tick(null);
      end
      tick(t);
    end
    drain();
  endtask

  // directed cases
  function automatic void push(pol_txn t);
    directed.push_back(t);
  endfunction

  function automatic pol_txn d_hdr(int key, bit crossing, int outcome, int records);
    pol_txn t;
    t = make_header(directed_key[key], directed_set);
    t.name = $sformatf("hdr k%0d", key);
    t.hold_ms = 32'd50;
    t.crossing = crossing;
    t.crossing_forced = 1'b1;
    t.exp_outcome = outcome;
    t.exp_records = records;
    return t;
  endfunction

  function automatic pol_txn d_sw(sw_op_e op, int key, int hold, bit is_static, int result,
                                  int records);
    pol_txn t;
    t = make_sw(op, directed_key[key], directed_set);
    t.name = $sformatf("sw op%0d k%0d", op, key);
    t.hold_ms = 32'd50;
    t.cmd.hold_ms = 32'(hold);
    t.cmd.is_static = is_static;
    t.exp_result = result;
    t.exp_records = records;
    return t;
  endfunction

  // every profile of the item gets these rates, and the frame is 64 bytes
  function automatic pol_txn d_rated(pol_txn t, int mant, int exponent, int tolerance_ns);
    t.rates_forced = 1'b1;
    t.forced_mant = RATE_MANT_W'(mant);
    t.forced_exp = RATE_EXP_W'(exponent);
    t.forced_tolerance = TOLERANCE_W'(tolerance_ns);
    t.item.len = LEN_W'(64);
    return t;
  endfunction

  function automatic pol_txn d_scan(int records);
    pol_txn t;
    t = make_scan(directed_set, 1'b1);
    t.name = "scan";
    t.exp_records = records;
    return t;
  endfunction

  // every auto entry has expired and been released after this, and static ones are deleted
  function automatic void d_flush();
    pol_txn t;
    t = d_scan(-1);
    t.gap = 12;
    t.ms_step = 100_000;
    t.epoch_step = 64;
    push(t);
    for (int k = 0; k < DIRECTED_KEYS; k++) begin
      push(d_sw(OP_POL_DELETE, k, 0, 1'b0, -1, -1));
    end
    t = d_scan(0);
    t.gap = 12;
    push(t);
  endfunction

  function automatic void build_directed();
    pol_txn t;
    int ok;
    int no;
    int nf;
    int upd;
    int full;
    int stale;
    ok = int'(RES_OK);
    no = int'(POL_NOT_LISTED);
    nf = int'(RES_NOT_FOUND);
    upd = int'(RES_UPDATED);
    full = int'(RES_FULL);
    stale = int'(RES_STALE);

    // full set: free ways, refusal with one overflow record per window
    t = d_sw(OP_POL_INSERT, 0, 10, 1'b0, ok, 1);
    t.ms_step = 1;
    push(t);
    push(d_sw(OP_POL_INSERT, 1, 100, 1'b0, ok, 1));
    push(d_sw(OP_POL_INSERT, 2, 100, 1'b1, ok, 1));
    push(d_sw(OP_POL_INSERT, 3, 100, 1'b0, ok, 1));
    push(d_sw(OP_POL_INSERT, 4, 100, 1'b0, full, 0));
    push(d_hdr(4, 1'b1, int'(POL_REFUSED), 1));
    push(d_hdr(4, 1'b1, int'(POL_REFUSED), 0));
    push(d_hdr(4, 1'b0, no, 0));
    t = d_hdr(4, 1'b1, int'(POL_REFUSED), 1);
    t.epoch_step = 1;
    push(t);

    // expired way replaced, own expired key reused beside a free way
    t = d_hdr(5, 1'b1, int'(POL_DETECTED), 2);
    t.ms_step = 20;
    push(t);
    push(d_sw(OP_POL_DELETE, 1, 0, 1'b0, ok, 1));
    t = d_hdr(0, 1'b1, int'(POL_DETECTED), 1);
    t.gap = 12;
    push(t);
    push(d_sw(OP_POL_DELETE, 0, 0, 1'b0, ok, 1));
    t = d_hdr(5, 1'b1, int'(POL_DETECTED), 2);
    t.ms_step = 60;
    push(t);
    push(d_hdr(5, 1'b0, -1, 0));
    push(d_sw(OP_POL_READ, 5, 0, 1'b0, ok, 0));
    push(d_sw(OP_POL_READ, 1, 0, 1'b0, nf, 0));
    push(d_sw(OP_POL_INSERT, 5, 7, 1'b1, upd, 0));
    d_flush();

    // headers right behind a detecting header
    t = d_hdr(6, 1'b1, int'(POL_DETECTED), 1);
    t.gap = 12;
    push(t);
    for (int i = 0; i < 7; i++) begin
      push(d_hdr(6, 1'b1, -1, 0));
    end
    d_flush();

    // software delete right behind the insert of the same key
    t = d_hdr(7, 1'b1, int'(POL_DETECTED), 1);
    t.gap = 12;
    push(t);
    push(d_sw(OP_POL_DELETE, 7, 0, 1'b0, ok, 1));
    push(d_hdr(7, 1'b0, no, 0));
    t = d_hdr(7, 1'b0, -1, 0);
    t.gap = 12;
    push(t);
    push(d_sw(OP_POL_INSERT, 7, 3, 1'b0, ok, 1));
    t = d_hdr(7, 1'b0, -1, 0);
    t.gap = 12;
    t.exp_s4_listed = 1;
    push(t);
    push(d_sw(OP_POL_DELETE, 7, 0, 1'b0, ok, 1));
    for (int i = 0; i < 5; i++) begin
      push(d_hdr(7, 1'b0, no, 0));
    end
    d_flush();

    // stale generation
    t = d_hdr(3, 1'b1, int'(POL_REFUSED), 1);
    t.gap = 12;
    t.gen_bump = 1'b1;
    push(t);
    push(d_hdr(3, 1'b1, int'(POL_DETECTED), 1));
    t = d_sw(OP_POL_INSERT, 2, 0, 1'b0, stale, 0);
    t.gap = 12;
    t.gen_bump = 1'b1;
    push(t);
    push(d_sw(OP_POL_INSERT, 3, 0, 1'b0, upd, 0));
    push(d_sw(OP_POL_INSERT, 2, 0, 1'b0, ok, 1));
    d_flush();

    // static entries outlive a scan
    push(d_sw(OP_POL_INSERT, 1, 2, 1'b1, ok, 1));
    push(d_sw(OP_POL_INSERT, 2, 2, 1'b0, ok, 1));
    t = d_scan(1);
    t.ms_step = 10;
    push(t);
    push(d_hdr(1, 1'b0, -1, 0));
    push(d_sw(OP_POL_READ, 1, 0, 1'b0, ok, 0));
    push(d_sw(OP_POL_READ, 2, 0, 1'b0, nf, 0));
    d_flush();

    // bucket at its limit: the second frame ends exactly at now plus the tolerance
    push(d_rated(d_sw(OP_POL_INSERT, 0, 0, 1'b0, ok, 1), 2048, 0, 4));
    push(d_rated(d_hdr(0, 1'b0, int'(POL_CONFORM), 0), 2048, 0, 4));
    push(d_rated(d_hdr(0, 1'b0, int'(POL_CONFORM), 0), 2048, 0, 4));
    t = d_rated(d_hdr(0, 1'b0, int'(POL_EXCEED), 0), 2048, 0, 4);
    t.exp_write = 0;
    push(t);

    // hold refresh of an exceeding header starts below half the hold time
    t = d_sw(OP_POL_INSERT, 1, 10, 1'b0, ok, 1);
    t.ms_step = 1;
    push(t);
    t = d_rated(d_hdr(1, 1'b0, int'(POL_EXCEED), 0), 4095, 5, 1);
    t.hold_ms = 10;
    t.ms_step = 5;
    t.exp_write = 0;
    push(t);
    t = d_rated(d_hdr(1, 1'b0, int'(POL_EXCEED), 0), 4095, 5, 1);
    t.hold_ms = 10;
    t.ms_step = 1;
    t.exp_write = 1;
    push(t);
    t = d_hdr(1, 1'b0, no, 0);
    t.ms_step = 10;
    push(t);
    d_flush();

    // expiry at the exact millisecond
    t = d_sw(OP_POL_INSERT, 0, 10, 1'b0, ok, 1);
    t.ms_step = 1;
    push(t);
    t = d_hdr(0, 1'b0, -1, 0);
    t.ms_step = 9;
    push(t);
    push(d_scan(0));
    t = d_hdr(0, 1'b0, no, 0);
    t.ms_step = 1;
    push(t);
    push(d_scan(1));
    d_flush();
  endfunction

  function automatic void build_pool();
    int unsigned sets[2];
    int unsigned set_count;
    logic [KEY_W-1:0] base;
    sets[0]   = (POL_SETS > 1) ? (POL_SETS / 2 + 3) % POL_SETS : 0;
    sets[1]   = (POL_SETS > 1) ? POL_SETS - 1 : 0;
    set_count = (POL_SETS > 1) ? 2 : 1;
    pool_size = (POL_SETS > 1) ? 12 : 7;
    pool_key.delete();
    pool_set.delete();
    base = {8'(rng.next()), 64'(rng.next())};
    for (int unsigned i = 0; i < pool_size; i++) begin
      if (i % 4 == 0) begin
        pool_key.push_back({8'(rng.next()), 64'(rng.next())});
      end else begin
        pool_key.push_back(pool_key[i-1] ^ (KEY_W'(1) << rng.below(KEY_W)));
      end
      pool_set.push_back(sets[i%set_count]);
    end
    directed_set = sets[0];
    for (int i = 0; i < DIRECTED_KEYS; i++) begin
      directed_key[i] = base ^ KEY_W'(i);
    end
  endfunction

  function automatic void cover_goal(string name, int unsigned count);
    $display("cover %-26s %0d", name, count);
    if (count > 0) begin
      pass_check();
    end else begin
      fail_check({"cover goal not reached: ", name});
    end
  endfunction

  function automatic void summary();
    for (int d = 1; d <= DISTANCES; d++) begin
      cover_goal($sformatf("same set at distance %0d", d), cover_distance[d]);
    end
    cover_goal("not listed", cover_outcome[int'(POL_NOT_LISTED)]);
    cover_goal("conforming", cover_outcome[int'(POL_CONFORM)]);
    cover_goal("exceeding", cover_outcome[int'(POL_EXCEED)]);
    cover_goal("detected", cover_outcome[int'(POL_DETECTED)]);
    cover_goal("detected and exceeding", cover_detected_exceed);
    cover_goal("refused", cover_outcome[int'(POL_REFUSED)]);
    cover_goal("listed, cost over tolerance", cover_no_fit);
    cover_goal("static entry hit", cover_static_hit);
    cover_goal("hold refresh", cover_refresh);
    cover_goal("bypass at s8", cover_bypass);
    cover_goal("software change behind s4", cover_change_exempt);
    cover_goal("insert by header", cover_cause[int'(REC_INSERT)][int'(CAUSE_INS_DETECTED)]);
    cover_goal("insert by software", cover_cause[int'(REC_INSERT)][int'(CAUSE_INS_SOFTWARE)]);
    cover_goal("release by scan", cover_cause[int'(REC_RELEASE)][int'(CAUSE_REL_EXPIRY)]);
    cover_goal("release by reuse", cover_cause[int'(REC_RELEASE)][int'(CAUSE_REL_REUSE)]);
    cover_goal("release by replace", cover_cause[int'(REC_RELEASE)][int'(CAUSE_REL_REPLACE)]);
    cover_goal("release by delete", cover_cause[int'(REC_RELEASE)][int'(CAUSE_REL_DELETE)]);
    cover_goal("overflow full", cover_cause[int'(REC_OVERFLOW)][int'(CAUSE_OVF_FULL)]);
    cover_goal("overflow stale", cover_cause[int'(REC_OVERFLOW)][int'(CAUSE_OVF_STALE)]);
    cover_goal("overflow held for the window", cover_ovf_quiet);
    cover_goal("overflow stamp retired", cover_ovf_retired);
    cover_goal("scan multi release", cover_scan_multi);
    cover_goal("result ok", cover_sw_result[int'(RES_OK)]);
    cover_goal("result not found", cover_sw_result[int'(RES_NOT_FOUND)]);
    cover_goal("result updated", cover_sw_result[int'(RES_UPDATED)]);
    cover_goal("result full", cover_sw_result[int'(RES_FULL)]);
    cover_goal("result stale", cover_sw_result[int'(RES_STALE)]);
    if (model.uninitialized_reads != 0) begin
      fail_check($sformatf("model read %0d rows never written", model.uninitialized_reads));
    end
  endfunction

  // cycle watchdog
  initial begin
    wait (watchdog_limit != 0);
    wait (cycle_count > watchdog_limit);
    fail_check("watchdog expired");
    $display("%0d passed, %0d failed", passed, failed);
    $fatal(1);
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 60_000;
    end
    rng = new(64'(seed));
    model = new();
    passed = 0;
    failed = 0;
    cycle_count = 0;
    case (seed % 3)
      0: ms_now = 32'd0;
      1: ms_now = 32'hFFFF_FF40;
      default: ms_now = 32'h7FFF_FF40;
    endcase
    ns_now = 64'(rng.next() >> 8);
    epoch_now = STAMP_BITS'(rng.next());
    gen_now = PSALT_GEN_W'(rng.next());
    gen_bump_pending = 1'b0;
    seq_next = '0;
    bubble_percent = 20;
    cross_percent = 20;
    last_key = '0;
    last_set = 0;
    for (int p = 0; p < PROFILES; p++) begin
      random_profile(p);
    end
    foreach (cover_distance[i]) cover_distance[i] = 0;
    foreach (cover_outcome[i]) cover_outcome[i] = 0;
    foreach (cover_sw_result[i]) cover_sw_result[i] = 0;
    foreach (cover_cause[i, j]) cover_cause[i][j] = 0;
    cover_bypass = 0;
    cover_change_exempt = 0;
    cover_refresh = 0;
    cover_ovf_quiet = 0;
    cover_ovf_retired = 0;
    cover_scan_multi = 0;
    cover_detected_exceed = 0;
    cover_static_hit = 0;
    cover_no_fit = 0;
    s3 = '0;
    s4 = '0;
    s5 = '0;
    s6 = '0;
    s7 = '0;
    s8 = '0;
    s8_costs = '0;
    s8_hold_ms = '0;
    s8_detect_profile = '0;
    sw_cmd = '0;
    psalt_gen = '0;
    s8_cross = 1'b0;
    s9_estimate = '0;
    build_pool();
    watchdog_limit = 64'(cycles) * 2 + 64'(8 * POL_SETS) + 64'd20000;
    $display("seed %0d, %0d sets, %0d profiles, ms from %h", seed, POL_SETS, PROFILES, ms_now);

    apply_reset(3);
    initialize();
    build_directed();
    run_directed();

    run_random(cycles / 2);
    apply_reset(3);
    initialize();
    run_random(cycles - cycles / 2);
    drain();
    read_back();

    summary();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
