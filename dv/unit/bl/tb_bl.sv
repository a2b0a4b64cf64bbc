module tb_bl;
  import shm_pkg::*;
  import tb_bl_pkg::*;

  localparam int STAGES = 11;
  localparam int SW_LAST = 9;
  localparam int FAIL_SHOW = 40;
  localparam int DIRECTED_KEYS = 9;
  localparam int HALF_PERIOD = 5;

  logic clk;
  logic rst_n;
  item_t s3;
  item_t s4;
  item_t s5;
  item_t s6;
  item_t s7;
  item_t s8;
  logic [31:0] s8_block_ms;
  sw_cmd_t sw_cmd;
  logic [BSALT_GEN_W-1:0] bsalt_gen;
  logic s4_listed;
  logic s8_listed;
  logic s8_can_insert;
  logic s8_insert_req;
  logic s8_retry;
  logic s8_insert_done;
  record_t [RECS_PER_ITEM-1:0] s9_rec;
  logic [RECS_PER_ITEM-1:0] s9_rec_valid;
  logic s9_sw_done;
  sw_resp_t s9_sw_resp;
  logic [BL_OCC_W-1:0] occupancy;
  logic s8_hdr_store;
  logic s8_sw_store;

  shm_bl u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_s3            (s3),
      .i_s4            (s4),
      .i_s5            (s5),
      .i_s6            (s6),
      .i_s7            (s7),
      .i_s8            (s8),
      .i_s8_block_ms   (s8_block_ms),
      .i_sw_cmd        (sw_cmd),
      .i_bsalt_gen     (bsalt_gen),
      .o_s4_listed     (s4_listed),
      .o_s8_listed     (s8_listed),
      .o_s8_can_insert (s8_can_insert),
      .i_s8_insert_req (s8_insert_req),
      .i_s8_retry      (s8_retry),
      .o_s8_insert_done(s8_insert_done),
      .o_s9_rec        (s9_rec),
      .o_s9_rec_valid  (s9_rec_valid),
      .o_s9_sw_done    (s9_sw_done),
      .o_s9_sw_resp    (s9_sw_resp),
      .o_occupancy     (occupancy),
      .o_s8_hdr_store  (s8_hdr_store),
      .o_s8_sw_store   (s8_sw_store)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  tb_rng rng;
  bl_model model;
  bl_txn pipe[STAGES];
  bl_txn directed[$];
  bl_expect s9_expect;
  bl_txn s9_txn;

  int unsigned seed;
  int unsigned cycles;
  longint unsigned cycle_count;
  longint unsigned watchdog_limit;
  int unsigned passed;
  int unsigned failed;
  logic [31:0] ms_now;
  logic [BSALT_GEN_W-1:0] gen_now;
  bit gen_bump_pending;
  logic [SEQ_W-1:0] seq_next;
  bit in_reset;

  // stimulus shape
  int unsigned bubble_percent;
  int unsigned pool_size;
  logic [63:0] pool_key[$];
  int unsigned pool_set[$];
  logic [63:0] last_key;
  int unsigned last_set;
  logic [63:0] last_other_key;
  int unsigned last_other_set;
  logic [63:0] directed_key[DIRECTED_KEYS];
  int unsigned directed_set;
  int unsigned directed_far_set;

  // coverage
  int unsigned cover_bypass;
  int unsigned cover_delete_exempt;
  int unsigned cover_refresh;
  int unsigned cover_replace;
  int unsigned cover_overflow_full;
  int unsigned cover_overflow_stale;
  int unsigned cover_quiet_refusal;
  int unsigned cover_scan_multi;
  int unsigned cover_sw_result[5];
  int unsigned cover_back_to_back;
  int unsigned cover_store_unrequested;
  int unsigned cover_other_listed;
  int unsigned cover_other_bypass;
  int unsigned cover_other_s4;
  int unsigned cover_other_same_set;
  int unsigned cover_other_own_set;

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

  function automatic string describe(bl_txn t);
    if (t == null) begin
      return "bubble";
    end
    return $sformatf(
        "%s kind %0d key %h set %0d other %h set %0d ms %h gen %0d op %0d",
        t.name,
        t.item.ctx.kind,
        t.item.key,
        t.item.hash.bl_set,
        t.item.other_key,
        t.item.hash.bl_other_set,
        t.item.ctx.ms,
        t.item.ctx.bsalt_gen,
        t.cmd.op
    );
  endfunction

  // item builders
  function automatic logic [BL_SET_W-1:0] set_index(int unsigned set);
    if (set >= BL_SETS) begin
      fail_check($sformatf("testbench made set %0d", set));
    end
    return BL_SET_W'(set);
  endfunction

  function automatic bl_txn new_item(item_kind_e kind);
    bl_txn t;
    t = new();
    t.item.valid = 1'b1;
    t.item.ctx.kind = kind;
    t.item.ctx.epoch = STAMP_BITS'(rng.next());
    t.item.ctx.bank = rng.percent(50);
    t.item.ctx.wsalt_sel = rng.percent(50);
    t.item.ctx.sweep_pos = SK_SET_W'(rng.next());
    t.item.hash.sk_set = SK_SET_W'(rng.next());
    t.item.hash.fp = FP_BITS'(rng.next());
    t.item.hash.bit_index = BM_IDX_W'(rng.next());
    t.item.hash.admit = rng.percent(12);
    t.block_ms = random_block();
    return t;
  endfunction

  function automatic logic [31:0] random_block();
    int unsigned pick;
    pick = rng.below(1000);
    if (pick < 5) begin
      return 32'h7FFF_FFFF;
    end else if (pick < 400) begin
      return 32'(1 + rng.below(8));
    end else if (pick < 850) begin
      return 32'(9 + rng.below(32));
    end
    return 32'(41 + rng.below(160));
  endfunction

  // other key fields of maintenance and software items are noise that must be ignored
  function automatic void other_noise(bl_txn t);
    int unsigned index;
    index = rng.below(pool_size);
    t.item.other_key = rng.percent(50) ? pool_key[index] : rng.next();
    t.item.hash.bl_other_set = set_index(rng.percent(50) ? pool_set[index] : rng.below(BL_SETS));
  endfunction

  function automatic bl_txn make_header(logic [63:0] key, int unsigned set, logic [63:0] other_key,
                                        int unsigned other_set);
    bl_txn t;
    t = new_item(ITEM_HDR);
    t.name = "header";
    t.item.key = key;
    t.item.other_key = other_key;
    t.item.counted = rng.percent(90);
    t.item.hash.bl_set = set_index(set);
    t.item.hash.bl_other_set = set_index(other_set);
    t.item.sk_read = rng.percent(50);
    return t;
  endfunction

  function automatic bl_txn make_sw(sw_op_e op, logic [63:0] key, int unsigned set,
                                    logic [31:0] arg);
    bl_txn t;
    t = new_item(ITEM_SW);
    t.name = "software";
    t.item.key = key;
    t.item.hash.bl_set = set_index(set);
    t.cmd.op = op;
    t.cmd.key = key;
    t.cmd.arg = arg;
    t.cmd.bitmap = BM_BITS'(rng.next());
    other_noise(t);
    return t;
  endfunction

  function automatic bl_txn make_scan(int unsigned set, bit with_bl);
    bl_txn t;
    t = new_item(ITEM_SCAN);
    t.name = "scan";
    t.item.ctx.scan_sk = 1'b1;
    t.item.ctx.scan_bl = with_bl;
    t.item.ctx.maint_bl_set = set_index(set);
    t.item.ctx.maint_sk_set = SK_SET_W'(rng.next());
    t.item.hash = '0;
    t.item.hash.bl_set = set_index(set);
    t.item.hash.sk_set = t.item.ctx.maint_sk_set;
    other_noise(t);
    return t;
  endfunction

  function automatic bl_txn make_init(int unsigned index);
    bl_txn t;
    t = new_item(ITEM_INIT);
    t.name = "init";
    t.item.ctx.scan_sk = 1'b1;
    t.item.ctx.scan_bl = index < BL_SETS;
    t.item.ctx.maint_sk_set = SK_SET_W'(index);
    t.item.ctx.maint_bl_set = set_index((index < BL_SETS) ? index : rng.below(BL_SETS));
    t.item.hash = '0;
    t.item.hash.bl_set = t.item.ctx.maint_bl_set;
    t.item.hash.sk_set = t.item.ctx.maint_sk_set;
    other_noise(t);
    return t;
  endfunction

  // random stimulus
  // the other key comes from the pool too, so that it meets entries inserted as keys
  function automatic bl_txn random_header();
    int unsigned index;
    logic [63:0] key;
    int unsigned set;
    if (last_key != '0 && rng.percent(10)) begin
      // the last source again after a key-mode change
      key = last_other_key;
      set = last_other_set;
      last_other_key = last_key;
      last_other_set = last_set;
      last_key = key;
      last_set = set;
    end else if (!rng.percent(50) || last_key == '0) begin
      if (rng.percent(5)) begin
        last_key = rng.next();
        last_set = rng.below(BL_SETS);
      end else begin
        index = rng.below(pool_size);
        last_key = pool_key[index];
        last_set = pool_set[index];
      end
      if (rng.percent(80)) begin
        index = rng.below(pool_size);
        last_other_key = pool_key[index];
        last_other_set = pool_set[index];
      end else begin
        last_other_key = rng.next();
        last_other_set = rng.below(BL_SETS);
      end
    end
    return make_header(last_key, last_set, last_other_key, last_other_set);
  endfunction

  function automatic bl_txn random_sw();
    int unsigned pick;
    int unsigned index;
    sw_op_e op;
    logic [31:0] arg;
    logic [63:0] key;
    int unsigned set;
    pick = rng.below(100);
    if (pick < 35) begin
      op = OP_BL_INSERT;
    end else if (pick < 65) begin
      op = OP_BL_DELETE;
    end else if (pick < 85) begin
      op = OP_BL_READ;
    end else if (pick < 90) begin
      op = OP_SK_INSERT;
    end else if (pick < 95) begin
      op = OP_SK_DELETE;
    end else begin
      op = OP_SK_READ;
    end
    pick = rng.below(100);
    if (pick < 50) begin
      arg = '0;
    end else if (pick < 98) begin
      arg = 32'(1 + rng.below(60));
    end else if (pick < 99) begin
      arg = 32'h7FFF_FFFF;
    end else begin
      arg = 32'hFFFF_FFF0 + 32'(rng.below(16));
    end
    if (rng.percent(90)) begin
      index = rng.below(pool_size);
      key   = pool_key[index];
      set   = pool_set[index];
    end else begin
      key = rng.next();
      set = rng.below(BL_SETS);
    end
    return make_sw(op, key, set, arg);
  endfunction

  function automatic bl_txn random_scan();
    int unsigned set;
    if (rng.percent(80)) begin
      set = pool_set[rng.below(pool_size)];
    end else begin
      set = rng.below(BL_SETS);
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

  function automatic bl_txn random_item();
    int unsigned pick;
    if (rng.percent(2)) begin
      bubble_percent = rng.percent(50) ? 0 : 10 + rng.below(50);
    end
    if (rng.percent(bubble_percent)) begin
      return null;
    end
    pick = rng.below(100);
    if (pick < 10 && !sw_busy()) begin
      return random_sw();
    end else if (pick < 22) begin
      return random_scan();
    end
    return random_header();
  endfunction

  function automatic bl_txn next_directed();
    bl_txn t;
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

  // s0 context
  function automatic void accept(bl_txn t);
    ms_now += t.ms_step;
    t.item.ctx.ms = ms_now;
    t.item.ctx.bsalt_gen = gen_now;
    if (t.is_kind(ITEM_HDR)) begin
      t.item.ctx.seq = seq_next;
      seq_next++;
    end
    if (t.gen_bump) begin
      gen_bump_pending = 1'b1;
    end
  endfunction

  // sketch side at s8
  function automatic void sketch_request(bl_txn t);
    bit listed;
    if (t == null || !t.is_kind(ITEM_HDR)) begin
      s8_insert_req = 1'b0;
      s8_retry = rng.percent(50);
      return;
    end
    if (!t.req_forced) begin
      listed = model.header_listed(t);
      t.insert_req = rng.percent(listed ? 3 : 35);
      t.retry = rng.percent(30);
    end
    s8_insert_req = t.insert_req;
    s8_retry = t.insert_req ? t.retry : rng.percent(50);
  endfunction

  function automatic item_t item_of(bl_txn t);
    return (t == null) ? item_t'('0) : t.item;
  endfunction

  task automatic drive();
    bl_txn sw;
    s3 = item_of(pipe[3]);
    s4 = item_of(pipe[4]);
    s5 = item_of(pipe[5]);
    s6 = item_of(pipe[6]);
    s7 = item_of(pipe[7]);
    s8 = item_of(pipe[8]);
    s8_block_ms = (pipe[8] == null) ? 32'(rng.next()) : pipe[8].block_ms;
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
      sw_cmd.key = rng.next();
      sw_cmd.arg = 32'(rng.next());
      sw_cmd.bitmap = BM_BITS'(rng.next());
    end
    bsalt_gen = gen_now;
    sketch_request(pipe[8]);
  endtask

  // registered outputs of the item that left s8 in the previous cycle
  function automatic void check_s9(bl_expect e, bl_txn t);
    int unsigned count;
    bit good;
    string why;
    good  = 1'b1;
    why   = "";
    count = (e == null) ? 0 : e.records.size();
    for (int i = 0; i < RECS_PER_ITEM; i++) begin
      if (s9_rec_valid[i] != (i < count)) begin
        good = 1'b0;
        why  = {why, $sformatf(" rec_valid[%0d]=%0b", i, s9_rec_valid[i])};
      end else if (i < count && s9_rec[i] !== e.records[i]) begin
        good = 1'b0;
        why  = {why, $sformatf(" rec[%0d]=%h expected %h", i, s9_rec[i], e.records[i])};
      end
    end
    if (count > RECS_PER_ITEM) begin
      good = 1'b0;
      why  = {why, $sformatf(" model made %0d records", count)};
    end
    if (s9_sw_done != ((e != null) && e.sw_done)) begin
      good = 1'b0;
      why  = {why, $sformatf(" sw_done=%0b", s9_sw_done)};
    end else if (s9_sw_done && s9_sw_resp !== e.sw_resp) begin
      good = 1'b0;
      why  = {why, $sformatf(" sw_resp=%h expected %h", s9_sw_resp, e.sw_resp)};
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

  function automatic void check_directed(bl_txn t, bl_expect e);
    string why;
    why = "";
    if (t.exp_listed >= 0 && e.listed != t.exp_listed[0]) begin
      why = {why, $sformatf(" listed %0b", e.listed)};
    end
    if (t.exp_done >= 0 && e.insert_done != t.exp_done[0]) begin
      why = {why, $sformatf(" insert_done %0b", e.insert_done)};
    end
    if (t.exp_records >= 0 && e.records.size() != t.exp_records) begin
      why = {why, $sformatf(" %0d records", e.records.size())};
    end
    if (t.exp_result >= 0 && (!e.sw_done || int'(e.sw_resp.result) != t.exp_result)) begin
      why = {why, $sformatf(" result %0d", e.sw_resp.result)};
    end
    if (t.exp_listed >= 0 || t.exp_done >= 0 || t.exp_records >= 0 || t.exp_result >= 0) begin
      if (why == "") begin
        pass_check();
      end else begin
        fail_check({"directed ", describe(t), ", model gives", why});
      end
    end
  endfunction

  function automatic void count_cover(bl_txn t, bl_expect e);
    int unsigned releases;
    releases = 0;
    foreach (e.records[i]) begin
      if (e.records[i].kind == REC_RELEASE) begin
        releases++;
        if (e.records[i].cause == CAUSE_REL_REFRESH) begin
          cover_refresh++;
        end
        if (e.records[i].cause == CAUSE_REL_REPLACE) begin
          cover_replace++;
        end
      end
      if (e.records[i].kind == REC_OVERFLOW && e.records[i].cause == CAUSE_OVF_FULL) begin
        cover_overflow_full++;
      end
      if (e.records[i].kind == REC_OVERFLOW && e.records[i].cause == CAUSE_OVF_STALE) begin
        cover_overflow_stale++;
      end
    end
    if (t.is_kind(ITEM_SCAN) && releases >= 2) begin
      cover_scan_multi++;
    end
    if (t.is_kind(
            ITEM_HDR
        ) && t.insert_req && t.retry && !e.insert_done && e.records.size() == 0 && !e.listed) begin
      cover_quiet_refusal++;
    end
    if (t.is_kind(ITEM_HDR) && e.hdr_store && !t.insert_req) begin
      cover_store_unrequested++;
    end
    if (e.sw_done) begin
      cover_sw_result[e.sw_resp.result]++;
    end
    if (t.is_kind(ITEM_HDR) && e.other_listed && !e.key_listed) begin
      cover_other_listed++;
      if (t.s4_seen && !t.s4_listed) begin
        cover_other_bypass++;
      end
      if (t.s4_listed) begin
        cover_other_s4++;
      end
      if (t.item.hash.bl_other_set == t.item.hash.bl_set) begin
        cover_other_same_set++;
      end else begin
        cover_other_own_set++;
      end
    end
    if (t.is_kind(
            ITEM_HDR
        ) && e.listed && pipe[9] != null && pipe[9].is_kind(
            ITEM_HDR
        ) && pipe[9].item.key == t.item.key && pipe[9].insert_req) begin
      cover_back_to_back++;
    end
  endfunction

  // combinational outputs and the model step
  task automatic check_comb();
    bl_txn t;
    bl_expect e;
    string why;
    bit expect_listed;
    bit expect_can;
    bit expect_done;

    t = pipe[4];
    if (t != null && t.is_kind(ITEM_HDR)) begin
      t.s4_seen   = 1'b1;
      t.s4_listed = s4_listed;
      if (t.exp_s4_listed >= 0) begin
        if (s4_listed !== t.exp_s4_listed[0]) begin
          fail_check($sformatf("s4 listed=%0b for %s", s4_listed, describe(t)));
        end else begin
          pass_check();
        end
      end
      t.delete_ahead = 1'b0;
      for (int k = 5; k <= 8; k++) begin
        if (pipe[k] != null && pipe[k].is_kind(ITEM_SW) && pipe[k].cmd.op == OP_BL_DELETE) begin
          t.delete_ahead = 1'b1;
        end
      end
    end else if (s4_listed !== 1'b0) begin
      fail_check({"s4 listed for ", describe(t)});
    end

    t = pipe[8];
    if (t == null) begin
      e = new();
      e.occupancy = model.occupancy;
      if (s8_listed !== 1'b0 || s8_can_insert !== 1'b0 || s8_insert_done !== 1'b0 ||
          s8_hdr_store !== 1'b0 || s8_sw_store !== 1'b0) begin
        fail_check("s8 outputs raised for a bubble");
      end
    end else begin
      e = model.step(t, t.is_kind(ITEM_HDR) && t.insert_req, t.retry, gen_now);
      expect_listed = t.is_kind(ITEM_HDR) && e.listed;
      expect_can = t.is_kind(ITEM_HDR) && e.can_insert;
      expect_done = t.is_kind(ITEM_HDR) && e.insert_done;
      why = "";
      if (s8_listed !== expect_listed) begin
        why = {why, $sformatf(" listed=%0b", s8_listed)};
      end
      if (s8_can_insert !== expect_can) begin
        why = {why, $sformatf(" can_insert=%0b", s8_can_insert)};
      end
      if (s8_insert_done !== expect_done) begin
        why = {why, $sformatf(" insert_done=%0b", s8_insert_done)};
      end
      if (s8_hdr_store !== e.hdr_store) begin
        why = {why, $sformatf(" hdr_store=%0b", s8_hdr_store)};
      end
      if (s8_sw_store !== e.sw_store) begin
        why = {why, $sformatf(" sw_store=%0b", s8_sw_store)};
      end
      if ((s8_sw_store || (s8_hdr_store && s8_insert_req)) !== e.stored) begin
        why = {why, $sformatf(" store=%0b", s8_sw_store || (s8_hdr_store && s8_insert_req))};
      end
      if (t.is_kind(ITEM_HDR) && t.s4_seen && t.s4_listed && !e.listed && !t.delete_ahead) begin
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
      if (t.is_kind(ITEM_HDR) && t.s4_listed && !e.listed && t.delete_ahead) begin
        cover_delete_exempt++;
      end
      check_directed(t, e);
      count_cover(t, e);
    end
    s9_expect = e;
    s9_txn = t;
  endtask

  // one clock: registered checks, shift, drive, combinational checks
  task automatic tick(bl_txn incoming);
    @(negedge clk);
    cycle_count++;
    if (!in_reset) begin
      check_s9(s9_expect, s9_txn);
    end
    if (gen_bump_pending) begin
      gen_now++;
      gen_bump_pending = 1'b0;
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
      check_comb();
    end
  endtask

  task automatic apply_reset(int unsigned length);
    in_reset = 1'b1;
    rst_n = 1'b0;
    for (int k = 0; k < STAGES; k++) begin
      pipe[k] = null;
    end
    for (int unsigned i = 0; i < length; i++) begin
      tick(null);
      if (i > 0) begin
        if (s9_rec_valid !== '0 || s9_sw_done !== 1'b0 || occupancy !== '0) begin
          fail_check("outputs not cleared in reset");
        end else begin
          pass_check();
        end
      end
    end
    model.clear();
    gen_bump_pending = 1'b0;
    s9_expect = new();
    s9_txn = null;
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic initialize();
    int unsigned extra;
    extra = (SK_SETS > BL_SETS) ? 3 : 0;
    for (int unsigned i = 0; i < BL_SETS + extra; i++) begin
      tick(make_init(i));
    end

    // no item follows initialization until it has left the pipeline
    drain();
  endtask

  task automatic drain();
    for (int k = 0; k < STAGES + 2; k++) begin
      tick(null);
    end
  endtask

  task automatic run_directed();
    while (directed.size() > 0) begin
      tick(next_directed());
    end
    drain();
  endtask

  task automatic run_random(int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      if (rng.percent(12)) begin
        ms_now++;
      end
      if (rng.percent(1) && rng.percent(30)) begin
        gen_bump_pending = 1'b1;
      end
      tick(random_item());
    end
  endtask

  // directed cases
  function automatic void push(bl_txn t);
    directed.push_back(t);
  endfunction

  // the other key of a directed header is never inserted unless a case says so
  function automatic bl_txn d_hdr(int key, bit req, bit retry, int listed, int done, int records);
    bl_txn t;
    t = make_header(directed_key[key], directed_set, ~directed_key[key], directed_set);
    t.name = $sformatf("hdr k%0d", key);
    t.block_ms = 32'd50;
    t.req_forced = 1'b1;
    t.insert_req = req;
    t.retry = retry;
    t.exp_listed = listed;
    t.exp_done = done;
    t.exp_records = records;
    return t;
  endfunction

  // a header keyed in the far set, with a directed key as its other key
  function automatic bl_txn d_pair(int key, int other, int unsigned other_set, int listed,
                                   int early_listed);
    bl_txn t;
    t = make_header(directed_key[key], directed_far_set, directed_key[other], other_set);
    t.name = $sformatf("hdr k%0d other k%0d", key, other);
    t.block_ms = 32'd50;
    t.req_forced = 1'b1;
    t.exp_listed = listed;
    t.exp_s4_listed = early_listed;
    t.exp_done = 0;
    t.exp_records = 0;
    return t;
  endfunction

  function automatic bl_txn d_sw(sw_op_e op, int key, int arg, int result, int records);
    bl_txn t;
    t = make_sw(op, directed_key[key], directed_set, 32'(arg));
    t.name = $sformatf("sw op%0d k%0d", op, key);
    t.block_ms = 32'd50;
    t.exp_result = result;
    t.exp_records = records;
    return t;
  endfunction

  function automatic bl_txn d_scan(int records);
    bl_txn t;
    t = make_scan(directed_set, 1'b1);
    t.name = "scan";
    t.exp_records = records;
    return t;
  endfunction

  // every directed entry has expired after this
  function automatic void d_flush();
    bl_txn t;
    t = d_scan(-1);
    t.gap = 12;
    t.ms_step = 100_000;
    push(t);
    t = d_scan(0);
    t.gap = 12;
    push(t);
  endfunction

  function automatic void build_directed();
    bl_txn t;

    // full set: free way, expired way, refusal
    t = d_sw(OP_BL_INSERT, 1, 10, int'(RES_OK), 1);
    t.ms_step = 1;
    push(t);
    push(d_sw(OP_BL_INSERT, 2, 100, int'(RES_OK), 1));
    push(d_sw(OP_BL_INSERT, 3, 100, int'(RES_OK), 1));
    push(d_sw(OP_BL_INSERT, 4, 100, int'(RES_OK), 1));
    push(d_sw(OP_BL_INSERT, 5, 100, int'(RES_FULL), 1));
    push(d_hdr(5, 1'b1, 1'b0, 0, 0, 1));
    push(d_hdr(5, 1'b1, 1'b1, 0, 0, 0));
    push(d_sw(OP_BL_DELETE, 2, 0, int'(RES_OK), 1));
    t = d_hdr(5, 1'b1, 1'b0, 0, 1, 1);
    t.gap = 12;
    push(t);
    t = d_hdr(6, 1'b1, 1'b0, 0, 1, 2);
    t.ms_step = 20;
    push(t);
    push(d_sw(OP_BL_READ, 1, 0, int'(RES_NOT_FOUND), 0));
    push(d_sw(OP_BL_READ, 6, 0, int'(RES_OK), 0));
    push(d_sw(OP_BL_INSERT, 6, 0, int'(RES_EXISTS), 0));
    t = d_hdr(3, 1'b1, 1'b0, 0, 1, 2);
    t.ms_step = 200;
    t.gap = 12;
    push(t);
    d_flush();

    // one key inserted twice in flight
    t = d_hdr(7, 1'b1, 1'b0, 0, 1, 1);
    t.gap = 12;
    push(t);
    push(d_hdr(7, 1'b1, 1'b0, 1, 0, 0));
    push(d_hdr(8, 1'b1, 1'b0, 0, 1, 1));
    push(d_hdr(8, 1'b1, 1'b1, 1, 0, 0));
    push(d_hdr(8, 1'b0, 1'b0, 1, 0, 0));
    d_flush();

    // headers right behind a crossing header
    t = d_hdr(1, 1'b1, 1'b0, 0, 1, 1);
    t.gap = 12;
    push(t);
    for (int i = 0; i < 7; i++) begin
      push(d_hdr(1, 1'b0, 1'b0, 1, 0, 0));
    end
    d_flush();

    // software delete right behind an insert of the same key
    t = d_hdr(2, 1'b1, 1'b0, 0, 1, 1);
    t.gap = 12;
    push(t);
    push(d_sw(OP_BL_DELETE, 2, 0, int'(RES_OK), 1));
    push(d_hdr(2, 1'b0, 1'b0, 0, 0, 0));
    push(d_hdr(2, 1'b1, 1'b0, 0, 1, 1));
    t = d_hdr(3, 1'b1, 1'b0, 0, 1, 1);
    t.gap = 12;
    push(t);
    t = d_hdr(3, 1'b0, 1'b0, 1, 0, 0);
    t.gap = 12;
    push(t);
    push(d_sw(OP_BL_DELETE, 3, 0, int'(RES_OK), 1));
    for (int i = 0; i < 5; i++) begin
      push(d_hdr(3, 1'b0, 1'b0, 0, 0, 0));
    end
    d_flush();

    // stale generation
    t = d_hdr(4, 1'b1, 1'b0, 0, 0, 1);
    t.gap = 12;
    t.gen_bump = 1'b1;
    push(t);
    push(d_hdr(4, 1'b1, 1'b0, 0, 1, 1));
    t = d_hdr(5, 1'b1, 1'b1, 0, 0, 0);
    t.gap = 12;
    t.gen_bump = 1'b1;
    push(t);
    t = d_sw(OP_BL_INSERT, 4, 0, int'(RES_STALE), 1);
    t.gen_bump = 1'b1;
    push(t);
    push(d_sw(OP_BL_INSERT, 6, 0, int'(RES_OK), 1));
    d_flush();

    // expiry at the exact millisecond
    t = d_sw(OP_BL_INSERT, 1, 10, int'(RES_OK), 1);
    t.ms_step = 1;
    push(t);
    t = d_hdr(1, 1'b0, 1'b0, 1, 0, 0);
    t.ms_step = 9;
    push(t);
    push(d_scan(0));
    t = d_hdr(1, 1'b0, 1'b0, 0, 0, 0);
    t.ms_step = 1;
    push(t);
    push(d_hdr(1, 1'b1, 1'b0, 0, 1, 2));
    push(d_sw(OP_BL_INSERT, 2, 5, int'(RES_OK), 1));
    t = d_scan(1);
    t.ms_step = 5;
    push(t);
    d_flush();

    // scan releases in way order
    push(d_sw(OP_BL_INSERT, 1, 3, int'(RES_OK), 1));
    push(d_sw(OP_BL_INSERT, 2, 100, int'(RES_OK), 1));
    push(d_sw(OP_BL_INSERT, 3, 3, int'(RES_OK), 1));
    push(d_sw(OP_BL_INSERT, 4, 3, int'(RES_OK), 1));
    t = d_scan(3);
    t.ms_step = 10;
    push(t);
    push(d_sw(OP_BL_READ, 2, 0, int'(RES_OK), 0));
    push(d_sw(OP_SK_READ, 2, 0, -1, 0));
    d_flush();

    // key-mode change: k1 listed, headers keyed k2 carry k1 as their other key
    t = d_hdr(1, 1'b1, 1'b0, 0, 1, 1);
    t.gap = 12;
    push(t);
    for (int i = 0; i < 7; i++) begin
      push(d_pair(2, 1, directed_set, 1, -1));
    end
    push(d_hdr(1, 1'b0, 1'b0, 1, 0, 0));
    push(d_pair(2, 3, directed_set, 0, -1));
    if (BL_SETS > 1) begin
      push(d_pair(2, 1, directed_far_set, 0, 0));
    end
    t = d_pair(2, 1, directed_set, 1, 1);
    t.gap = 12;
    t.ms_step = 49;
    push(t);
    t = d_pair(2, 1, directed_set, 0, 0);
    t.ms_step = 1;
    push(t);
    t = d_pair(2, 1, directed_set, 0, 0);
    t.gap = 12;
    push(t);

    // the same through a software refresh and delete of k1
    push(d_sw(OP_BL_INSERT, 1, 100, int'(RES_OK), 2));
    for (int i = 0; i < 3; i++) begin
      push(d_pair(2, 1, directed_set, 1, -1));
    end
    push(d_sw(OP_BL_DELETE, 1, 0, int'(RES_OK), 1));
    for (int i = 0; i < 5; i++) begin
      push(d_pair(2, 1, directed_set, 0, -1));
    end
    t = d_pair(2, 1, directed_set, 0, 0);
    t.gap = 12;
    push(t);
    d_flush();
  endfunction

  function automatic void build_pool();
    int unsigned sets[3];
    int unsigned set_count;
    sets[0]   = 0;
    sets[1]   = BL_SETS / 2 + 5;
    sets[2]   = BL_SETS - 1;
    set_count = (BL_SETS > 1) ? 3 : 1;
    pool_size = (BL_SETS > 1) ? 15 : 6;
    pool_key.delete();
    pool_set.delete();
    for (int unsigned i = 0; i < pool_size; i++) begin
      if (i % 3 == 0) begin
        pool_key.push_back(rng.next());
      end else begin
        pool_key.push_back(pool_key[i-1] ^ (64'd1 << rng.below(64)));
      end
      pool_set.push_back(sets[i%set_count]);
    end
    directed_set = (BL_SETS > 1) ? BL_SETS / 2 + 5 : 0;
    directed_far_set = 0;
    for (int i = 0; i < DIRECTED_KEYS; i++) begin
      directed_key[i] = 64'hD1AC_0000_0000_0000 | 64'(i);
    end
  endfunction

  function automatic void cover_goal(string name, int unsigned count);
    $display("cover %-22s %0d", name, count);
    if (count > 0) begin
      pass_check();
    end else begin
      fail_check({"cover goal not reached: ", name});
    end
  endfunction

  function automatic void summary();
    cover_goal("bypass at s8", cover_bypass);
    cover_goal("delete behind lookup", cover_delete_exempt);
    cover_goal("refresh", cover_refresh);
    cover_goal("replace", cover_replace);
    cover_goal("overflow full", cover_overflow_full);
    cover_goal("overflow stale", cover_overflow_stale);
    cover_goal("quiet refusal", cover_quiet_refusal);
    cover_goal("scan multi release", cover_scan_multi);
    cover_goal("back to back insert", cover_back_to_back);
    cover_goal("store unrequested", cover_store_unrequested);
    cover_goal("listed by other key", cover_other_listed);
    cover_goal("other key bypass at s8", cover_other_bypass);
    cover_goal("other key at s4", cover_other_s4);
    cover_goal("other key same set", cover_other_same_set);
    if (BL_SETS > 1) begin
      cover_goal("other key own set", cover_other_own_set);
    end
    cover_goal("result ok", cover_sw_result[RES_OK]);
    cover_goal("result not found", cover_sw_result[RES_NOT_FOUND]);
    cover_goal("result exists", cover_sw_result[RES_EXISTS]);
    cover_goal("result full", cover_sw_result[RES_FULL]);
    cover_goal("result stale", cover_sw_result[RES_STALE]);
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
      cycles = 40_000;
    end
    rng = new(64'(seed));
    model = new();
    passed = 0;
    failed = 0;
    cycle_count = 0;
    watchdog_limit = 64'(cycles) + 64'(4 * BL_SETS) + 64'd4000;
    case (seed % 3)
      0: ms_now = 32'd0;
      1: ms_now = 32'hFFFF_FF40;
      default: ms_now = 32'h7FFF_FF40;
    endcase
    gen_now = BSALT_GEN_W'(rng.next());
    gen_bump_pending = 1'b0;
    seq_next = '0;
    bubble_percent = 20;
    last_key = '0;
    last_set = 0;
    last_other_key = '0;
    last_other_set = 0;
    cover_bypass = 0;
    cover_delete_exempt = 0;
    cover_refresh = 0;
    cover_replace = 0;
    cover_overflow_full = 0;
    cover_overflow_stale = 0;
    cover_quiet_refusal = 0;
    cover_scan_multi = 0;
    cover_back_to_back = 0;
    cover_store_unrequested = 0;
    cover_other_listed = 0;
    cover_other_bypass = 0;
    cover_other_s4 = 0;
    cover_other_same_set = 0;
    cover_other_own_set = 0;
    foreach (cover_sw_result[i]) cover_sw_result[i] = 0;
    s8_insert_req = 1'b0;
    s8_retry = 1'b0;
    s3 = '0;
    s4 = '0;
    s5 = '0;
    s6 = '0;
    s7 = '0;
    s8 = '0;
    s8_block_ms = '0;
    sw_cmd = '0;
    bsalt_gen = '0;
    build_pool();
    $display("seed %0d, %0d sets, ms from %h", seed, BL_SETS, ms_now);

    apply_reset(3);
    initialize();
    build_directed();
    run_directed();

    run_random(cycles / 2);
    apply_reset(3);
    initialize();
    run_random(cycles - cycles / 2);
    drain();

    summary();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
