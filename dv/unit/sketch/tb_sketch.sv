module tb_sketch;
  import shm_pkg::*;
  import tb_sketch_pkg::*;

  localparam int STAGES = 14;
  localparam int HOPS = 5;
  localparam int DRAIN_CYCLES = 12;
  localparam int PHASE_CYCLES = 2500;
  localparam int REPORT_LIMIT = 20;
  localparam int RAM_DISTANCE = HOPS + 1;
  localparam int ACTIVITY_DISTANCE = HOPS + 2;
  localparam sk_case_e HELD_CASES[30] = '{
      CASE_HIT_REPORTED,
      CASE_HIT_REPORTED_OLD,
      CASE_ALLOC_FREE,
      CASE_TAKE_LOWERED,
      CASE_ALLOC_REPLACE,
      CASE_REFUSED_FREE,
      CASE_SPARED_REPORTED,
      CASE_BOTH_REPORTED,
      CASE_CANDIDATE_ESTABLISHED,
      CASE_CANDIDATE_ACTIVITY,
      CASE_CANDIDATE_NEWEST,
      CASE_CANDIDATE_OLDER,
      CASE_MISS_REFUSED,
      CASE_REFUSAL_STEP,
      CASE_REFUSAL_UNESTABLISHED,
      CASE_REFUSED_BESIDE_OPEN,
      CASE_CLAIM_ADMITTED,
      CASE_CLAIM_REFUSED,
      CASE_CLAIM_CLEARED,
      CASE_REPLACE_ESTABLISHED,
      CASE_REPLACE_LOWERED,
      CASE_ACTIVITY_RAISED,
      CASE_UNCOUNTED_REPORTED,
      CASE_RETRY_INSERTED,
      CASE_RETRY_RESTAMP,
      CASE_REPORTED_AGED,
      CASE_OVERDUE_HEADER,
      CASE_SW_INSERT_MISS,
      CASE_SW_INSERT_OLD,
      CASE_SCAN_RETIRED
  };
`ifdef SHM_SIZE_FORMAL
  localparam int RANDOM_CYCLES = 200_000;
  localparam int SET_POOL[8] = '{0, 1, 2, 3, 0, 1, 2, 3};
  localparam int BIT_POOL_SIZE = 16;
  localparam int THRESHOLDS[8] = '{THRESHOLD_RESET, 1, 2, 3, 4, 8, 12, BM_BITS};
  localparam int STARVE_LAST_PHASE = 0;
  localparam int FAST_WINDOWS = 100;
  localparam int SLOW_WINDOWS = 12;
`else
  localparam int RANDOM_CYCLES = 100_000;
  localparam int SET_POOL[8] = '{0, 1, 2, 3, 64, 4096, SK_SETS - 2, SK_SETS - 1};
  localparam int BIT_POOL_SIZE = 24;
  localparam int THRESHOLDS[8] = '{THRESHOLD_RESET, 1, 2, 3, 5, 8, 12, 20};
  localparam int STARVE_LAST_PHASE = 1;
  localparam int FAST_WINDOWS = 4;
  localparam int SLOW_WINDOWS = 2;
`endif
  localparam int WATCHDOG_CYCLES = RANDOM_CYCLES + 64 * SK_SETS + 40_000;
  localparam logic [FP_BITS-1:0] FP_POOL[5] = '{
      32'h1234_5678,
      32'h1234_5679,
      32'h9234_5678,
      32'h0000_0000,
      32'hffff_ffff
  };

  typedef struct {
    bit                 bubble;
    bit                 window_end;
    item_kind_e         kind;
    sw_op_e             op;
    int                 set;
    logic [FP_BITS-1:0] fp;
    int                 bit_index;
    bit                 admit;
    bit                 counted;
    bit                 listed;
    bit                 read_listed;
    bit                 can_insert;
    int                 threshold;
    logic [BM_BITS-1:0] bitmap;
  } spec_t;

  typedef struct {
    item_t            item;
    logic             listed;
    logic             can_insert;
    logic [CNT_W-1:0] threshold;
    int               tag;
    sk_expect_t       expect_s9;
  } stage_t;

  typedef struct {
    sk_outcome_e outcome;
    logic        insert_req;
    logic        retry;
    logic        wrote;
    logic        sw_done;
    sw_resp_t    sw_resp;
    sk_claim_t   claim;
    sk_row_t     row;
  } seen_t;

  typedef struct {
    int bubble_pct;
    int window_permille;
    int scan_pct;
    int sw_pct;
    int set_span;
    int fp_span;
    int admit_pct;
    int listed_pct;
    int insert_pct;
  } phase_t;

  logic                    clk;
  logic                    rst_n = 1'b0;
  int                      cycle;

  item_t                   s4;
  item_t                   s5;
  item_t                   s6;
  item_t                   s7;
  item_t                   s8;
  logic        [CNT_W-1:0] s7_threshold;
  logic        [CNT_W-1:0] s8_threshold;
  logic                    s8_listed;
  logic                    s8_can_insert;
  sw_cmd_t                 sw_cmd;
  sk_outcome_e             s8_outcome;
  logic                    s8_insert_req;
  logic                    s8_retry;
  logic                    s9_sw_done;
  sw_resp_t                s9_sw_resp;

  shm_sketch dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_s4           (s4),
      .i_s5           (s5),
      .i_s6           (s6),
      .i_s7           (s7),
      .i_s8           (s8),
      .i_s7_threshold (s7_threshold),
      .i_s8_threshold (s8_threshold),
      .i_sw_cmd       (sw_cmd),
      .i_s8_listed    (s8_listed),
      .i_s8_can_insert(s8_can_insert),
      .o_s8_outcome   (s8_outcome),
      .o_s8_insert_req(s8_insert_req),
      .o_s8_retry     (s8_retry),
      .o_s9_sw_done   (s9_sw_done),
      .o_s9_sw_resp   (s9_sw_resp)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("0 passed, 1 failed");
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  sketch_model model = new();
  stage_t pipe[STAGES];
  seen_t seen[int];
  int next_tag = 0;
  int case_hits[CASE_COUNT];
  int hop_hits[HOPS+1];
  int case_distance[CASE_COUNT][HOPS+1];
  int passed = 0;
  int failed = 0;
  longint unsigned rng = 64'h5348_4d53_4b45_5443;

  // state sampled at s0
  // the pass ages follow the scanner rules instead of random flags, because random flags can
  // make two fresh slots of one set hold the same fingerprint
  logic [STAMP_BITS-1:0] epoch = '0;
  int sweep_pos = 0;
  int cur_age = 0;
  int prev_age = 0;
  logic [SEQ_W-1:0] seq = '0;
  int sw_free_cycle = 0;
  bit hold_ages = 0;
  phase_t phase;
  int threshold = THRESHOLD_RESET;

  // random numbers
  function automatic int unsigned draw(int unsigned range);
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return int'(64'(rng[47:16]) % 64'(range));
  endfunction

  function automatic bit chance(int pct);
    return draw(100) < pct;
  endfunction

  function automatic logic [BM_BITS-1:0] random_bitmap();
    logic [BM_BITS-1:0] bits;
    int pick;
    for (int i = 0; i < BM_BITS; i++) begin
      bits[i] = 1'(draw(2));
    end
    pick = int'(draw(4));
    case (pick)
      0: return '0;
      1: return '1;
      2: return bits & {BM_BITS / 16{16'h0101}};
      default: return bits;
    endcase
  endfunction

  function automatic int random_bit();
    if (BIT_POOL_SIZE >= BM_BITS) return int'(draw(BM_BITS));
    if (draw(4) == 0) return BM_BITS - 1 - int'(draw(4));
    return int'(draw(BIT_POOL_SIZE - 4));
  endfunction

  // checks
  function automatic void report(bit ok, string text);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic void check_s9();
    sk_expect_t e;
    logic wr_en;
    logic [SK_SET_W-1:0] wr_set;
    sk_set_t wr_row;
    bit ok;
    bit lookup;
    int tag;
    string got;
    string want;

    e = pipe[9].expect_s9;
    tag = pipe[9].tag;
    wr_en = dut.u_ram.i_wr_en;
    wr_set = dut.u_ram.i_wr_addr;
    wr_row = dut.u_ram.i_wr_data;

    // table write
    if (pipe[9].item.valid) begin
      if (wr_en) begin
        ok = e.write_may && (wr_set == e.set) && same_state(wr_row.ways, e.row) &&
            same_claim(wr_row.claim, e.claim);
      end else begin
        ok = !e.write_must;
      end
      got  = row_text(wr_row.claim, wr_row.ways);
      want = row_text(e.claim, e.row);
      report(ok, $sformatf(
             "tag %0d kind %0d write %0d set %0d%s, expected must %0d may %0d set %0d%s",
             tag,
             pipe[9].item.ctx.kind,
             wr_en,
             wr_set,
             got,
             e.write_must,
             e.write_may,
             e.set,
             want
             ));
      if (seen.exists(tag)) begin
        seen[tag].wrote = wr_en;
        seen[tag].claim = wr_row.claim;
        seen[tag].row   = wr_row.ways;
      end
    end else if (wr_en) begin
      report(0, "write without an item at s9");
    end

    // live-copy lookup at s4 for every item that may read the row
    lookup = pipe[4].item.valid && ((pipe[4].item.ctx.kind == ITEM_HDR) ? 1'b1 :
        (pipe[4].item.ctx.kind == ITEM_SW) ? pipe[4].item.sk_read :
        (pipe[4].item.ctx.kind == ITEM_SCAN) ? pipe[4].item.ctx.scan_sk : 1'b0);
    ok = (dut.u_ram.i_rd_en == lookup) &&
        (!lookup || (dut.u_ram.i_rd_addr == pipe[4].item.hash.sk_set));
    if (pipe[4].item.valid || dut.u_ram.i_rd_en) begin
      report(ok, $sformatf(
             "tag %0d lookup %0d set %0d, expected lookup %0d set %0d",
             pipe[4].tag,
             dut.u_ram.i_rd_en,
             dut.u_ram.i_rd_addr,
             lookup,
             pipe[4].item.hash.sk_set
             ));
    end

    // macro access at s6, only for items that need the row
    ok = dut.u_ram.i_rd_access == (pipe[6].item.valid && pipe[6].item.sk_read);
    if (pipe[6].item.valid || dut.u_ram.i_rd_access) begin
      report(ok, $sformatf(
             "tag %0d access %0d, expected %0d",
             pipe[6].tag,
             dut.u_ram.i_rd_access,
             pipe[6].item.sk_read
             ));
    end

    // software response
    if (e.sw_done || s9_sw_done) begin
      ok = (s9_sw_done == e.sw_done) && (s9_sw_resp == e.sw_resp);
      report(ok, $sformatf(
             "tag %0d sw done %0d resp %p, expected %0d %p",
             tag,
             s9_sw_done,
             s9_sw_resp,
             e.sw_done,
             e.sw_resp
             ));
      if (seen.exists(tag)) begin
        seen[tag].sw_done = s9_sw_done;
        seen[tag].sw_resp = s9_sw_resp;
      end
    end
  endfunction

  // older items that wrote the set of the item at s8, by distance, and the cases taken by the
  // distance of the youngest of them (0 when the row comes from the ram)
  function automatic void cover_hops(sk_case_e cases[$]);
    int sharing = 0;
    int youngest = 0;
    if (!pipe[8].item.valid || !pipe[8].item.sk_read) return;
    for (int d = 1; d <= HOPS; d++) begin
      if (pipe[8+d].item.valid && pipe[8+d].expect_s9.write_must &&
          (pipe[8+d].expect_s9.set == pipe[8].item.hash.sk_set)) begin
        hop_hits[d]++;
        sharing++;
        if (youngest == 0) youngest = d;
      end
    end
    if (sharing > 1) hop_hits[0]++;
    foreach (cases[i]) case_distance[cases[i]][youngest]++;
  endfunction

  function automatic void check_coverage();
    for (int c = 1; c < CASE_COUNT; c++) begin
      $display("case %-20s %0d", sk_case_e'(c), case_hits[c]);
      report(case_hits[c] > 0, $sformatf("case %s never taken", sk_case_e'(c)));
    end
    for (int d = 0; d <= HOPS; d++) begin
      if (d == 0) $display("older writes to the same set, several: %0d", hop_hits[d]);
      else $display("older write to the same set at distance %0d: %0d", d, hop_hits[d]);
      report(hop_hits[d] > 0, $sformatf("no older write at distance %0d", d));
    end
    foreach (HELD_CASES[i]) begin
      $write("case %-22s by distance", HELD_CASES[i]);
      for (int d = 0; d <= HOPS; d++) begin
        $write(" %0d", case_distance[HELD_CASES[i]][d]);
        report(case_distance[HELD_CASES[i]][d] > 0, $sformatf(
               "case %s never taken at distance %0d", HELD_CASES[i], d));
      end
      $write("\n");
    end
  endfunction

  function automatic void check_s8();
    sk_expect_t e;
    bit ok;
    seen_t s;

    e = model.step(pipe[8].item, pipe[8].listed, pipe[8].can_insert, pipe[8].threshold, sw_cmd);
    pipe[8].expect_s9 = e;
    foreach (e.cases[i]) case_hits[e.cases[i]]++;
    cover_hops(e.cases);
    ok = (s8_outcome == e.outcome) && (s8_insert_req == e.insert_req) && (s8_retry == e.retry);
    if (pipe[8].item.valid) begin
      report(ok, $sformatf(
             "tag %0d kind %0d set %0d fp %08x bit %0d outcome %s req %0d retry %0d, expected %s %0d %0d",
             pipe[8].tag,
             pipe[8].item.ctx.kind,
             pipe[8].item.hash.sk_set,
             pipe[8].item.hash.fp,
             pipe[8].item.hash.bit_index,
             s8_outcome.name(),
             s8_insert_req,
             s8_retry,
             e.outcome.name(),
             e.insert_req,
             e.retry
             ));
      s.outcome = s8_outcome;
      s.insert_req = s8_insert_req;
      s.retry = s8_retry;
      s.wrote = 0;
      s.sw_done = 0;
      s.sw_resp = '0;
      s.claim = '0;
      s.row = '0;
      seen[pipe[8].tag] = s;
    end else if (!ok) begin
      report(0, "outcome without an item at s8");
    end
  endfunction

  // stimulus
  function automatic stage_t make_stage(spec_t sp);
    stage_t st;
    st.item = '0;
    st.listed = 1'b0;
    st.can_insert = 1'b0;
    st.threshold = '0;
    st.tag = next_tag;
    st.expect_s9 = model.step('0, 0, 0, '0, '0);
    next_tag++;

    if (sp.window_end) begin
      epoch++;
      if ((cur_age < 255) && !hold_ages) cur_age++;
      if ((prev_age < 255) && !hold_ages) prev_age++;
    end
    if (sp.bubble) return st;

    st.item.valid = 1'b1;
    st.item.ctx.kind = sp.kind;
    st.item.ctx.ms = MS_BITS'(cycle);
    st.item.ctx.epoch = epoch;
    st.item.ctx.bank = 1'(draw(2));
    st.item.ctx.sweep_pos = SK_SET_W'(sweep_pos);
    st.item.ctx.cur_pass_old = cur_age >= 128;
    st.item.ctx.prev_pass_old = prev_age >= 128;
    st.item.ctx.seq = seq;
    st.item.key = {32'(draw(32'hffff_ffff)), 32'(draw(32'hffff_ffff))};
    st.item.hash.bl_set = BL_SET_W'(draw(BL_SETS));
    st.listed = sp.listed;
    st.can_insert = sp.can_insert;
    st.threshold = CNT_W'(sp.threshold);

    case (sp.kind)
      ITEM_HDR: begin
        st.item.counted = sp.counted;
        st.item.hash.sk_set = SK_SET_W'(sp.set);
        st.item.hash.fp = sp.fp;
        st.item.hash.bit_index = BM_IDX_W'(sp.bit_index);
        st.item.hash.admit = sp.admit;
        st.item.sk_read = !sp.listed || sp.read_listed;
        seq++;
      end
      ITEM_SW: begin
        st.item.hash.sk_set = SK_SET_W'(sp.set);
        st.item.hash.fp = sp.fp;
        st.item.hash.bit_index = BM_IDX_W'(sp.bit_index);
        st.item.hash.admit = sp.admit;
        st.item.sk_read = sp.op inside {OP_SK_INSERT, OP_SK_DELETE, OP_SK_READ};
        sw_cmd.op = sp.op;
        sw_cmd.key = st.item.key;
        sw_cmd.arg = 32'(draw(32'hffff_ffff));
        sw_cmd.bitmap = sp.bitmap;
        sw_free_cycle = cycle + STAGES + 1;
      end
      ITEM_SCAN: begin
        st.item.ctx.scan_sk = 1'b1;
        st.item.ctx.scan_bl = 1'(draw(2));
        st.item.ctx.maint_sk_set = SK_SET_W'(sweep_pos);
        st.item.ctx.maint_bl_set = BL_SET_W'(draw(BL_SETS));
        st.item.hash.sk_set = SK_SET_W'(sweep_pos);
        st.item.hash.bl_set = st.item.ctx.maint_bl_set;
        st.item.sk_read = 1'b1;
        if (sweep_pos == SK_SETS - 1) begin
          sweep_pos = 0;
          prev_age  = cur_age;
          cur_age   = 0;
        end else begin
          sweep_pos++;
        end
      end
      default: begin
        st.item.ctx.scan_sk = 1'b1;
        st.item.ctx.scan_bl = sp.set < BL_SETS;
        st.item.ctx.maint_sk_set = SK_SET_W'(sp.set);
        st.item.ctx.maint_bl_set = BL_SET_W'(sp.set);
        st.item.hash.sk_set = SK_SET_W'(sp.set);
        st.item.hash.bl_set = BL_SET_W'(sp.set);
        st.item.sk_read = 1'b0;
      end
    endcase
    return st;
  endfunction

  function automatic spec_t bubble();
    spec_t sp;
    sp.bubble = 1;
    sp.window_end = 0;
    sp.kind = ITEM_HDR;
    sp.op = OP_NONE;
    sp.set = 0;
    sp.fp = '0;
    sp.bit_index = 0;
    sp.admit = 0;
    sp.counted = 0;
    sp.listed = 0;
    sp.read_listed = 0;
    sp.can_insert = 0;
    sp.threshold = 0;
    sp.bitmap = '0;
    return sp;
  endfunction

  function automatic spec_t header(int set, logic [FP_BITS-1:0] fp, int bit_index, int limit);
    spec_t sp = bubble();
    sp.bubble = 0;
    sp.kind = ITEM_HDR;
    sp.set = set;
    sp.fp = fp;
    sp.bit_index = bit_index;
    sp.counted = 1;
    sp.admit = 1;
    sp.can_insert = 1;
    sp.threshold = limit;
    return sp;
  endfunction

  function automatic spec_t software(sw_op_e op, int set, logic [FP_BITS-1:0] fp,
                                     logic [BM_BITS-1:0] bitmap);
    spec_t sp = bubble();
    sp.bubble = 0;
    sp.kind = ITEM_SW;
    sp.op = op;
    sp.set = set;
    sp.fp = fp;
    sp.bitmap = bitmap;
    sp.listed = 1'(draw(2));
    sp.can_insert = 1'(draw(2));
    return sp;
  endfunction

  function automatic spec_t random_spec();
    spec_t sp;
    int pick;

    if (chance(phase.bubble_pct)) begin
      sp = bubble();
    end else begin
      pick = int'(draw(100));
      if (pick < phase.scan_pct) begin
        sp = bubble();
        sp.bubble = 0;
        sp.kind = ITEM_SCAN;
        sp.listed = 1'(draw(2));
        sp.can_insert = 1'(draw(2));
      end else if ((pick < phase.scan_pct + phase.sw_pct) && (cycle >= sw_free_cycle)) begin
        sp = software(
            sw_op_e'(1 + draw(
                6
            )),
            SET_POOL[draw(
                phase.set_span
            )],
            FP_POOL[draw(
                phase.fp_span
            )],
            random_bitmap()
        );
        sp.bit_index = random_bit();
        sp.admit = 1'(draw(2));
      end else begin
        sp = header(SET_POOL[draw(phase.set_span)], FP_POOL[draw(phase.fp_span)], random_bit(),
                    threshold);
        sp.admit = chance(phase.admit_pct);
        sp.counted = draw(16) != 0;
        sp.listed = chance(phase.listed_pct);
        sp.read_listed = 1'(draw(2));
        sp.can_insert = chance(phase.insert_pct);
      end
    end
    sp.window_end = draw(1000) < phase.window_permille;
    return sp;
  endfunction

  function automatic phase_t random_phase(bit starve);
    phase_t ph;
    ph.bubble_pct = (draw(3) == 0) ? 0 : int'(draw(40));
    ph.window_permille = (draw(3) == 0) ? FAST_WINDOWS : int'(draw(SLOW_WINDOWS));
    ph.scan_pct = (draw(3) == 0) ? 40 : int'(draw(10));
    ph.sw_pct = int'(draw(8));
    ph.set_span = 1 + int'(draw(8));
    ph.fp_span = 1 + int'(draw(5));
    ph.admit_pct = (draw(2) == 0) ? 12 : 50;
    ph.listed_pct = int'(draw(15));
    ph.insert_pct = int'(draw(101));
    if (starve) begin
      ph.window_permille = 300;
      ph.scan_pct = 0;
    end
    return ph;
  endfunction

  // one cycle: shift, inject, drive and check
  task automatic step(spec_t sp, bit wait_edge = 1);
    if (wait_edge) @(negedge clk);
    for (int k = STAGES - 1; k > 0; k--) begin
      pipe[k] = pipe[k-1];
    end
    pipe[0] = make_stage(sp);
    if ((cycle >= sw_free_cycle) && !(!sp.bubble && (sp.kind == ITEM_SW))) begin
      sw_cmd.op = sw_op_e'(draw(8));
      sw_cmd.key = {32'(draw(32'hffff_ffff)), 32'(draw(32'hffff_ffff))};
      sw_cmd.arg = 32'(draw(32'hffff_ffff));
      sw_cmd.bitmap = random_bitmap();
    end
    // sk_read is decided only at the end of s4, so the unit gets its complement there
    s4 = pipe[4].item;
    s4.sk_read = !pipe[4].item.sk_read;
    s5 = pipe[5].item;
    s6 = pipe[6].item;
    s7 = pipe[7].item;
    s8 = pipe[8].item;
    s7_threshold = pipe[7].threshold;
    s8_threshold = pipe[8].threshold;
    s8_listed = pipe[8].listed;
    s8_can_insert = pipe[8].can_insert;
    #0.5;
    check_s9();
    check_s8();
  endtask

  task automatic drain();
    repeat (DRAIN_CYCLES) step(bubble());
  endtask

  // reset with items in flight, then the initialization sweep
  task automatic restart(int cycles = 3);

    // items in flight stay on the ports for the first reset cycle, as the pipeline registers
    // clear only at its end
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      for (int k = 0; k < STAGES; k++) begin
        pipe[k] = make_stage(bubble());
      end
      s4 = '0;
      s5 = '0;
      s6 = '0;
      s7 = '0;
      s8 = '0;
    end
    model.reset();
    epoch = '0;
    sweep_pos = 0;
    cur_age = 0;
    prev_age = 0;
    seq = '0;
    sw_free_cycle = 0;

    // the first initialization item enters in the first cycle out of reset
    rst_n = 1'b1;
    for (int s = 0; s < SK_SETS; s++) begin
      spec_t sp = bubble();
      sp.bubble = 0;
      sp.kind = ITEM_INIT;
      sp.set = s;
      sp.listed = 1'(draw(2));
      step(sp, s != 0);
    end
  endtask

  // a software op waits until the one before it has left s9
  task automatic run_list(spec_t list[$], output int tags[$]);
    tags.delete();
    foreach (list[i]) begin
      if (!list[i].bubble && (list[i].kind == ITEM_SW)) begin
        while (cycle < sw_free_cycle) step(bubble());
      end
      tags.push_back(next_tag);
      step(list[i]);
    end
    drain();
  endtask

  // directed expectations
  function automatic void expect_outcome(int tag, sk_outcome_e outcome, bit insert_req, bit retry,
                                         string name);
    bit ok = seen.exists(
        tag
    ) && (seen[tag].outcome == outcome) && (seen[tag].insert_req == insert_req) &&
        (seen[tag].retry == retry);
    report(ok, $sformatf(
           "%s: tag %0d expected %s req %0d retry %0d", name, tag, outcome.name(), insert_req, retry
           ));
  endfunction

  function automatic void expect_writes(int first, int last, int count, string name);
    int total = 0;
    for (int t = first; t <= last; t++) begin
      if (seen.exists(t) && seen[t].wrote) total++;
    end
    report(total == count, $sformatf(
           "%s: %0d writes from tag %0d to %0d, expected %0d", name, total, first, last, count));
  endfunction

  function automatic void expect_read(int tag, sw_result_e result, int way, int count, bit reported,
                                      logic [BM_BITS-1:0] bitmap, string name);
    bit ok = seen.exists(tag) && seen[tag].sw_done && (seen[tag].sw_resp.result == result);
    if (ok && (result == RES_OK)) begin
      ok = (seen[tag].sw_resp.way == 2'(way)) && (seen[tag].sw_resp.count == CNT_W'(count)) &&
          (seen[tag].sw_resp.reported == reported) && (seen[tag].sw_resp.bitmap == bitmap) &&
          (seen[tag].sw_resp.stamp == epoch);
    end
    report(ok, $sformatf(
           "%s: read tag %0d expected result %0d way %0d count %0d", name, tag, result, way, count
           ));
  endfunction

  function automatic logic [BM_BITS-1:0] bits_from(int low, int high);
    logic [BM_BITS-1:0] bits = '0;
    for (int i = low; i <= high; i++) begin
      bits[i] = 1'b1;
    end
    return bits;
  endfunction

  // one source every cycle on one set across a window end
  task automatic directed_rollover();
    spec_t list[$];
    int tags[$];
    localparam logic [FP_BITS-1:0] KEY = 32'h0bad_cafe;

    restart();
    for (int i = 0; i < 12; i++) begin
      list.push_back(header(1, KEY, i, 7));
      if (i == 6) list[i].window_end = 1;
    end
    list.push_back(software(OP_SK_READ, 1, KEY, '0));
    run_list(list, tags);
    for (int i = 0; i < 12; i++) expect_outcome(tags[i], SK_COUNTED, 0, 0, "rollover");
    expect_writes(tags[0], tags[11], 12, "rollover");
    expect_read(tags[12], RES_OK, 0, 6, 0, bits_from(6, 11), "rollover");

    // crossing in the last cycle before the window end, and the reported slot kept across it
    list.delete();
    for (int i = 0; i < 11; i++) begin
      list.push_back(header(2, KEY, i, 6));
      list[i].can_insert = 0;
      if (i == 6) list[i].window_end = 1;
    end
    list.push_back(software(OP_SK_READ, 2, KEY, '0));
    run_list(list, tags);
    for (int i = 0; i < 5; i++) expect_outcome(tags[i], SK_COUNTED, 0, 0, "rollover crossing");
    expect_outcome(tags[5], SK_CROSSING, 1, 0, "rollover crossing");
    for (int i = 6; i < 11; i++) expect_outcome(tags[i], SK_REPORTED, 1, 1, "rollover crossing");
    expect_writes(tags[6], tags[6], 1, "rollover crossing restamp");
    expect_writes(tags[7], tags[10], 0, "rollover crossing");
    expect_read(tags[11], RES_OK, 0, 6, 1, bits_from(0, 5), "rollover crossing");
  endtask

  // crossing followed at once by the same source
  task automatic directed_crossing();
    spec_t list[$];
    int tags[$];
    localparam logic [FP_BITS-1:0] KEY = 32'h1234_5678;

    restart();
    for (int i = 0; i < 3; i++) list.push_back(header(3, KEY, i, 3));
    list.push_back(header(3, KEY, 3, 3));
    list[3].listed = 1;
    list[3].read_listed = 1;
    list.push_back(header(3, KEY, 4, 3));
    list.push_back(software(OP_SK_READ, 3, KEY, '0));
    run_list(list, tags);
    expect_outcome(tags[0], SK_COUNTED, 0, 0, "crossing");
    expect_outcome(tags[1], SK_COUNTED, 0, 0, "crossing");
    expect_outcome(tags[2], SK_CROSSING, 1, 0, "crossing");
    expect_outcome(tags[3], SK_SKIPPED, 0, 0, "crossing");
    expect_outcome(tags[4], SK_COUNTED, 0, 0, "crossing");
    expect_writes(tags[0], tags[2], 3, "crossing");
    expect_writes(tags[3], tags[3], 0, "crossing");
    expect_read(tags[5], RES_OK, 0, 1, 0, bits_from(4, 4), "crossing");
  endtask

  // refused crossing, then refused and successful retries
  task automatic directed_retry();
    spec_t list[$];
    int tags[$];
    localparam logic [FP_BITS-1:0] KEY = 32'h9234_5678;

    restart();
    for (int i = 0; i < 3; i++) list.push_back(header(0, KEY, i, 3));
    list[2].can_insert = 0;
    list.push_back(header(0, KEY, 3, 3));
    list[3].can_insert = 0;
    list.push_back(header(0, KEY, 5, 3));
    list[4].can_insert = 0;
    list.push_back(software(OP_SK_READ, 0, KEY, '0));
    list.push_back(header(0, KEY, 6, 3));
    list.push_back(header(0, KEY, 7, 3));
    list.push_back(software(OP_SK_READ, 0, KEY, '0));
    run_list(list, tags);
    expect_outcome(tags[2], SK_CROSSING, 1, 0, "retry");
    expect_outcome(tags[3], SK_REPORTED, 1, 1, "retry");
    expect_outcome(tags[4], SK_REPORTED, 1, 1, "retry");
    expect_writes(tags[3], tags[4], 0, "retry refused");
    expect_read(tags[5], RES_OK, 0, 3, 1, bits_from(0, 2), "retry");
    expect_outcome(tags[6], SK_REPORTED, 1, 1, "retry");
    expect_writes(tags[6], tags[6], 1, "retry success");
    expect_outcome(tags[7], SK_COUNTED, 0, 0, "retry");
    expect_read(tags[8], RES_OK, 0, 1, 0, bits_from(7, 7), "retry");
  endtask

  // a bit that is already set writes nothing
  task automatic directed_bit_set();
    spec_t list[$];
    int tags[$];
    localparam logic [FP_BITS-1:0] KEY = 32'h0000_0000;

    restart();
    for (int i = 0; i < 6; i++) list.push_back(header(1, KEY, 5, BM_BITS));
    for (int i = 0; i < 3; i++) begin
      list.push_back(bubble());
      list.push_back(header(1, KEY, 5, BM_BITS));
    end
    list.push_back(software(OP_SK_READ, 1, KEY, '0));
    run_list(list, tags);
    for (int i = 0; i < 12; i++) begin
      if (!list[i].bubble) expect_outcome(tags[i], SK_COUNTED, 0, 0, "bit set");
    end
    expect_writes(tags[0], tags[11], 1, "bit set");
    expect_read(tags[12], RES_OK, 0, 1, 0, bits_from(5, 5), "bit set");
  endtask

  // about one miss in eight into a full set is admitted, and a refused one retries through the claim
  task automatic directed_admission();
    spec_t list[$];
    int tags[$];
    localparam logic [FP_BITS-1:0] KEY_A = 32'haaaa_0001;
    localparam logic [FP_BITS-1:0] KEY_B = 32'hbbbb_0002;
    localparam logic [FP_BITS-1:0] KEY_C = 32'hcccc_0003;
    localparam logic [FP_BITS-1:0] KEY_D = 32'hdddd_0004;

    restart();
    for (int i = 0; i < 3; i++) list.push_back(header(2, KEY_A, i, BM_BITS));
    for (int i = 0; i < 2; i++) list.push_back(header(2, KEY_B, i, BM_BITS));
    for (int i = 0; i < 16; i++) begin
      list.push_back(header(2, KEY_C, 9, BM_BITS));
      list[5+i].admit = (i % 8) == 7;
    end
    list.push_back(software(OP_SK_READ, 2, KEY_A, '0));
    list.push_back(software(OP_SK_READ, 2, KEY_B, '0));
    list.push_back(software(OP_SK_READ, 2, KEY_C, '0));
    run_list(list, tags);
    for (int i = 0; i < 8; i++) expect_outcome(tags[5+i], SK_UNTRACKED, 0, 0, "admission");
    for (int i = 8; i < 16; i++) expect_outcome(tags[5+i], SK_COUNTED, 0, 0, "admission");
    expect_writes(tags[5], tags[20], 2, "admission");
    expect_read(tags[21], RES_NOT_FOUND, 0, 0, 0, '0, "admission");
    expect_read(tags[22], RES_OK, 1, 2, 0, bits_from(0, 1), "admission");
    expect_read(tags[23], RES_OK, 0, 1, 0, bits_from(9, 9), "admission");

    // way 1 has the lower activity, is refused once and then replaced
    list.delete();
    list.push_back(header(2, KEY_C, 10, BM_BITS));
    list.push_back(header(2, KEY_C, 11, BM_BITS));
    list.push_back(header(2, KEY_D, 0, BM_BITS));
    list.push_back(header(2, KEY_D, 1, BM_BITS));
    list.push_back(software(OP_SK_READ, 2, KEY_B, '0));
    list.push_back(software(OP_SK_READ, 2, KEY_D, '0));
    run_list(list, tags);
    expect_outcome(tags[2], SK_UNTRACKED, 0, 0, "admission activity");
    expect_outcome(tags[3], SK_COUNTED, 0, 0, "admission activity");
    expect_read(tags[4], RES_NOT_FOUND, 0, 0, 0, '0, "admission activity");
    expect_read(tags[5], RES_OK, 1, 1, 0, bits_from(1, 1), "admission activity");
  endtask

  // scan ops on overdue sets and on old slots
  task automatic directed_scan();
    spec_t list[$];
    int tags[$];
    spec_t scan;
    localparam logic [FP_BITS-1:0] KEY_A = 32'h5ca0_0001;
    localparam logic [FP_BITS-1:0] KEY_B = 32'h5ca0_0002;

    scan = bubble();
    scan.bubble = 0;
    scan.kind = ITEM_SCAN;

    restart();
    list.push_back(header(0, KEY_A, 1, BM_BITS));
    for (int i = 0; i < 130; i++) begin
      list.push_back(bubble());
      list[$].window_end = 1;
    end
    list.push_back(header(1, KEY_B, 2, BM_BITS));
    for (int i = 0; i < 4; i++) list.push_back(scan);
    list.push_back(software(OP_SK_READ, 1, KEY_B, '0));
    run_list(list, tags);
    expect_outcome(tags[131], SK_COUNTED, 0, 0, "scan overdue");
    expect_writes(tags[131], tags[131], 1, "scan overdue");
    for (int i = 0; i < 4; i++) begin
      expect_writes(tags[132+i], tags[132+i], (i < 2) ? 1 : 0, "scan overdue");
    end
    expect_read(tags[136], RES_NOT_FOUND, 0, 0, 0, '0, "scan overdue");

    // ages held at zero so that only the stamp age can clear a slot
    restart();
    hold_ages = 1;
    list.delete();
    list.push_back(header(0, KEY_A, 1, BM_BITS));
    for (int i = 0; i < 120; i++) begin
      list.push_back(bubble());
      list[$].window_end = 1;
    end
    list.push_back(header(1, KEY_B, 2, BM_BITS));
    for (int i = 0; i < 8; i++) begin
      list.push_back(bubble());
      list[$].window_end = 1;
    end
    for (int i = 0; i < 2; i++) list.push_back(scan);
    list.push_back(software(OP_SK_READ, 1, KEY_B, '0));
    run_list(list, tags);
    hold_ages = 0;
    expect_writes(tags[130], tags[130], 1, "scan age");
    expect_writes(tags[131], tags[131], 0, "scan age");
  endtask

  // gap bubbles put the next item gap + 1 behind the last one, and five or more reach the ram
  function automatic void pad(ref spec_t list[$], input int gap, input bit window_end = 0);
    for (int i = 0; i < gap; i++) begin
      list.push_back(bubble());
      if (window_end && (i == 0)) list[$].window_end = 1;
    end
  endfunction

  // a refused crossing leaves a reported slot in way 0
  function automatic void report_source(ref spec_t list[$], input int set,
                                        input logic [FP_BITS-1:0] fp, input int first);
    for (int i = 0; i < 3; i++) begin
      list.push_back(header(set, fp, first + i, 3));
      list[$].can_insert = 0;
    end
  endfunction

  // headers of one source on consecutive bits, the last one distance items ahead of the next item
  function automatic void count_source(
      ref spec_t list[$], input int set, input logic [FP_BITS-1:0] fp, input int first,
      input int ones, input int distance, input int limit = BM_BITS, input bit can_insert = 1);
    for (int i = 0; i < ones; i++) begin
      list.push_back(header(set, fp, first + i, limit));
      list[$].can_insert = can_insert;
    end
    pad(list, distance - 1);
  endfunction

  // admitted misses of one source on consecutive bits, each distance items behind the item before
  function automatic void miss_run(ref spec_t list[$], ref int at[$], input int set,
                                   input logic [FP_BITS-1:0] fp, input int first, input int count,
                                   input int distance, input int limit = BM_BITS);
    for (int i = 0; i < count; i++) begin
      at.push_back(list.size());
      list.push_back(header(set, fp, first + i, limit));
      pad(list, distance - 1);
    end
  endfunction

  // the slot that an item wrote in the given way, with the newest flag checked unless it is -1
  function automatic void expect_slot(int tag, int way, logic [FP_BITS-1:0] fp, int ones,
                                      int activity, string name, bit reported = 0, int newest = -1);
    sk_slot_t slot;
    bit ok = seen.exists(tag) && seen[tag].wrote;
    if (ok) begin
      slot = seen[tag].row[way];
      ok = slot.valid && (slot.fp == fp) && ($countones(slot.bitmap) == ones) &&
          (slot.reported == reported) && (slot.activity == SK_ACTIVITY_W'(activity)) &&
          ((newest < 0) || (slot.newest == 1'(newest)));
    end
    report(ok, $sformatf(
           "%s: tag %0d expected way %0d fp %08x ones %0d reported %0d activity %0d newest %0d",
           name,
           tag,
           way,
           fp,
           ones,
           reported,
           activity,
           newest
           ));
  endfunction

  function automatic void expect_freed(int tag, int way, string name);
    bit ok = seen.exists(tag) && seen[tag].wrote && !seen[tag].row[way].valid;
    report(ok, $sformatf("%s: tag %0d expected a write that frees way %0d", name, tag, way));
  endfunction

  function automatic void expect_sw_way(int tag, int way, string name);
    bit ok = seen.exists(tag) && seen[tag].sw_done && (seen[tag].sw_resp.way == 2'(way));
    report(ok, $sformatf("%s: software insert tag %0d expected in way %0d", name, tag, way));
  endfunction

  // activity, newest flag and the candidate of admitted misses, each decision taken distance items
  // behind the write that it depends on
  task automatic directed_activity(int distance);
    spec_t list[$];
    int tags[$];
    int raise[6];
    int tie[$];
    int lowered[$];
    int replaced[$];
    int fewer[$];
    int beside[$];
    int newest[$];
    int take;
    int new_bit;
    int after_bit;
    int cleared_at;
    int edge_at;
    int below_at;
    int soft_hit;
    int after_hit;
    int soft_miss;
    int after_miss;
    int before_cross;
    int cross_at;
    int after_cross;
    int rival;
    int cross_refused;
    int active_at;
    int newest_hit;
    int newest_miss;
    string name;
    string what;
    localparam int LIMIT = 12;
    localparam int LIMIT_EDGE = 14;
    localparam int LIMIT_WIDE = 16;
    localparam int LIMIT_LOW = 6;
    localparam int RAISE_BITS[6] = '{0, 1, 1, 2, 3, 4};
    localparam int RAISE_ONES[6] = '{1, 2, 2, 3, 4, 5};
    localparam int RAISE_ACTIVITY[6] = '{0, 1, 1, 2, 3, 3};
    localparam logic [FP_BITS-1:0] KEY_A = 32'h1a1a_0001;
    localparam logic [FP_BITS-1:0] KEY_B = 32'h2b2b_0002;
    localparam logic [FP_BITS-1:0] KEY_C = 32'h3c3c_0003;
    localparam logic [FP_BITS-1:0] KEY_D = 32'h4d4d_0004;
    localparam logic [FP_BITS-1:0] KEY_E = 32'h6f6f_0006;
    localparam logic [FP_BITS-1:0] KEY_F = 32'h7a7a_0007;
    localparam logic [FP_BITS-1:0] KEY_X = 32'h5e5e_0005;

    name = $sformatf("activity at distance %0d", distance);
    restart();

    // new bits raise the activity to 3, a repeated bit writes nothing
    for (int i = 0; i < 6; i++) begin
      raise[i] = list.size();
      list.push_back(header(0, KEY_A, RAISE_BITS[i], BM_BITS));
      pad(list, distance - 1);
    end

    // a new bit of way 0 makes it the active candidate, refused beside an established way 1
    count_source(list, 1, KEY_A, 0, 5, 1);
    count_source(list, 1, KEY_X, 8, 1, distance, LIMIT);
    take = list.size();
    count_source(list, 1, KEY_B, 9, 1, distance, LIMIT);
    count_source(list, 1, KEY_B, 10, 4, 1);
    new_bit = list.size();
    count_source(list, 1, KEY_A, 5, 1, distance);
    after_bit = list.size();
    list.push_back(header(1, KEY_C, 13, LIMIT));

    // a take caps the other way at 1, the less active way is replaced, and between two ways at an
    // activity of 0 that are not established the one that is not the newest is replaced
    count_source(list, 2, KEY_A, 0, 3, distance);
    cleared_at = list.size();
    count_source(list, 2, KEY_B, 8, 1, distance);
    miss_run(list, tie, 2, KEY_C, 9, 1, distance, LIMIT);
    miss_run(list, tie, 2, KEY_D, 10, 1, distance, LIMIT);
    miss_run(list, tie, 2, KEY_X, 11, 1, distance, LIMIT);
    miss_run(list, tie, 2, KEY_E, 12, 1, distance, LIMIT);

    // unequal activities, and only the candidate is lowered
    count_source(list, 3, KEY_A, 0, 4, 1);
    count_source(list, 3, KEY_B, 0, 2, 1);
    count_source(list, 3, KEY_A, 4, 2, distance);
    miss_run(list, lowered, 3, KEY_C, 8, 3, distance, LIMIT_LOW);

    // established at exactly a third of the threshold and one below, with way 0 written by software
    // at an activity of 0, so that only its level decides between it and the newest way 1
    pad(list, STAGES, 1);
    list.push_back(software(OP_SK_INSERT, 0, KEY_A, bits_from(0, 3)));
    pad(list, distance - 1);
    count_source(list, 0, KEY_B, 8, 1, distance);
    edge_at = list.size();
    list.push_back(header(0, KEY_C, 12, LIMIT_EDGE));
    list.push_back(software(OP_SK_INSERT, 1, KEY_A, bits_from(0, 2)));
    pad(list, distance - 1);
    count_source(list, 1, KEY_B, 8, 1, distance);
    below_at = list.size();
    list.push_back(header(1, KEY_C, 12, LIMIT_EDGE));

    // a replacement lowers the kept way by one, which the next miss needs
    count_source(list, 2, KEY_A, 0, 2, 1);
    count_source(list, 2, KEY_X, 8, 3, distance);
    miss_run(list, replaced, 2, KEY_B, 12, 1, distance, LIMIT_WIDE);
    miss_run(list, replaced, 2, KEY_C, 13, 1, distance, LIMIT);
    miss_run(list, replaced, 2, KEY_D, 14, 1, distance, LIMIT);

    // fewer ones at equal activity, then lower activity against more ones
    count_source(list, 3, KEY_A, 0, 5, 1);
    count_source(list, 3, KEY_B, 0, 4, 1);
    count_source(list, 3, KEY_A, 5, 3, distance);
    miss_run(list, fewer, 3, KEY_C, 8, 4, distance, LIMIT);
    count_source(list, 3, KEY_C, 12, 3, distance);
    miss_run(list, fewer, 3, KEY_D, 0, 3, distance, LIMIT_LOW);

    // software insert on a hit
    pad(list, STAGES, 1);
    count_source(list, 0, KEY_A, 0, 4, 1);
    count_source(list, 0, KEY_B, 0, 4, 1);
    soft_hit = list.size();
    list.push_back(software(OP_SK_INSERT, 0, KEY_A, bits_from(0, 4)));
    pad(list, distance - 1);
    after_hit = list.size();
    list.push_back(header(0, KEY_C, 8, LIMIT));

    // software insert on a miss
    count_source(list, 1, KEY_A, 0, 5, 1);
    count_source(list, 1, KEY_X, 0, 4, 1);
    soft_miss = list.size();
    list.push_back(software(OP_SK_INSERT, 1, KEY_D, bits_from(0, 5)));
    pad(list, distance - 1);
    after_miss = list.size();
    list.push_back(header(1, KEY_C, 8, LIMIT));

    // a replacing header crosses at threshold 1 and frees its slot, after one refusal
    count_source(list, 2, KEY_A, 0, 4, 1);
    count_source(list, 2, KEY_X, 8, 1, distance);
    before_cross = list.size();
    list.push_back(header(2, KEY_B, 9, 1));
    pad(list, distance - 1);
    cross_at = list.size();
    list.push_back(header(2, KEY_B, 10, 1));
    pad(list, distance - 1);
    after_cross = list.size();
    list.push_back(header(2, KEY_C, 10, LIMIT));
    count_source(list, 2, KEY_C, 11, 3, 1);
    rival = list.size();
    list.push_back(header(2, KEY_D, 14, LIMIT));

    // the way beside a reported one
    report_source(list, 3, KEY_A, 0);
    count_source(list, 3, KEY_B, 0, 4, distance);
    miss_run(list, beside, 3, KEY_C, 8, 4, distance, LIMIT);

    // the same crossing refused, which leaves a reported slot
    pad(list, STAGES, 1);
    count_source(list, 2, KEY_A, 0, 4, 1);
    count_source(list, 2, KEY_X, 8, 1, distance);
    list.push_back(header(2, KEY_B, 9, 1));
    list[$].can_insert = 0;
    pad(list, distance - 1);
    cross_refused = list.size();
    list.push_back(header(2, KEY_B, 10, 1));
    list[$].can_insert = 0;

    // an active candidate is refused beside a way that is not established
    count_source(list, 0, KEY_A, 0, 1, distance);
    count_source(list, 0, KEY_B, 8, 3, 1);
    count_source(list, 0, KEY_A, 1, 1, distance);
    active_at = list.size();
    list.push_back(header(0, KEY_C, 12, LIMIT));

    // software inserts write the newest flag clear, so the next tie replaces their way
    count_source(list, 1, KEY_A, 0, 1, 1);
    count_source(list, 1, KEY_B, 8, 1, distance);
    miss_run(list, newest, 1, KEY_C, 10, 1, distance, LIMIT);
    newest_hit = list.size();
    list.push_back(software(OP_SK_INSERT, 1, KEY_C, bits_from(0, 2)));
    pad(list, distance - 1);
    miss_run(list, newest, 1, KEY_D, 11, 1, distance, LIMIT);
    newest_miss = list.size();
    list.push_back(software(OP_SK_INSERT, 1, KEY_E, bits_from(0, 2)));
    pad(list, distance - 1);
    miss_run(list, newest, 1, KEY_F, 12, 1, distance, LIMIT);
    run_list(list, tags);

    what = {name, " raised"};
    for (int i = 0; i < 6; i++) begin
      expect_outcome(tags[raise[i]], SK_COUNTED, 0, 0, what);
      if ((i != 0) && (RAISE_ONES[i] == RAISE_ONES[i-1])) begin
        expect_writes(tags[raise[i]], tags[raise[i]], 0, what);
      end else begin
        expect_slot(tags[raise[i]], 0, KEY_A, RAISE_ONES[i], RAISE_ACTIVITY[i], what, 0, 1);
      end
    end

    what = {name, " new bit"};
    expect_outcome(tags[take], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[take], 0, KEY_A, 5, 1, what, 0, 0);
    expect_slot(tags[take], 1, KEY_X, 1, 0, what, 0, 1);
    expect_claim(tags[take], 1, KEY_B, what);
    expect_slot(tags[new_bit], 0, KEY_A, 6, 1, what);
    expect_outcome(tags[after_bit], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[after_bit], 0, KEY_A, 6, 0, what);
    expect_slot(tags[after_bit], 1, KEY_B, 4, 3, what);

    what = {name, " take"};
    expect_outcome(tags[cleared_at], SK_COUNTED, 0, 0, what);
    expect_slot(tags[cleared_at], 0, KEY_A, 3, 1, what, 0, 0);
    expect_slot(tags[cleared_at], 1, KEY_B, 1, 1, what, 0, 1);

    what = {name, " tie"};
    expect_outcome(tags[tie[0]], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[tie[0]], 0, KEY_A, 3, 1, what, 0, 0);
    expect_slot(tags[tie[0]], 1, KEY_B, 1, 0, what, 0, 1);
    expect_claim(tags[tie[0]], 1, KEY_C, what);
    expect_outcome(tags[tie[1]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[tie[1]], 0, KEY_A, 3, 0, what, 0, 0);
    expect_slot(tags[tie[1]], 1, KEY_D, 1, 0, what, 0, 1);
    expect_outcome(tags[tie[2]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[tie[2]], 0, KEY_X, 1, 0, what, 0, 1);
    expect_slot(tags[tie[2]], 1, KEY_D, 1, 0, what, 0, 0);
    expect_outcome(tags[tie[3]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[tie[3]], 0, KEY_X, 1, 0, what, 0, 0);
    expect_slot(tags[tie[3]], 1, KEY_E, 1, 0, what, 0, 1);

    what = {name, " lowered"};
    for (int i = 0; i < 2; i++) begin
      expect_outcome(tags[lowered[i]], SK_UNTRACKED, 0, 0, what);
      expect_slot(tags[lowered[i]], 0, KEY_A, 6, 3, what, 0, 0);
      expect_slot(tags[lowered[i]], 1, KEY_B, 2, 1 - i, what, 0, 1);
    end
    expect_outcome(tags[lowered[2]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[lowered[2]], 0, KEY_A, 6, 2, what, 0, 0);
    expect_slot(tags[lowered[2]], 1, KEY_C, 1, 0, what, 0, 1);

    what = {name, " established edge"};
    expect_outcome(tags[edge_at], SK_COUNTED, 0, 0, what);
    expect_slot(tags[edge_at], 0, KEY_A, 4, 0, what, 0, 0);
    expect_slot(tags[edge_at], 1, KEY_C, 1, 0, what, 0, 1);
    expect_outcome(tags[below_at], SK_COUNTED, 0, 0, what);
    expect_slot(tags[below_at], 0, KEY_C, 1, 0, what, 0, 1);
    expect_slot(tags[below_at], 1, KEY_B, 1, 0, what, 0, 0);

    what = {name, " replaced"};
    expect_outcome(tags[replaced[0]], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[replaced[0]], 0, KEY_A, 2, 0, what, 0, 0);
    expect_slot(tags[replaced[0]], 1, KEY_X, 3, 3, what, 0, 1);
    expect_claim(tags[replaced[0]], 1, KEY_B, what);
    expect_outcome(tags[replaced[1]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[replaced[1]], 0, KEY_C, 1, 0, what, 0, 1);
    expect_slot(tags[replaced[1]], 1, KEY_X, 3, 2, what, 0, 0);
    expect_outcome(tags[replaced[2]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[replaced[2]], 0, KEY_D, 1, 0, what, 0, 1);
    expect_slot(tags[replaced[2]], 1, KEY_X, 3, 1, what, 0, 0);

    what = {name, " fewer ones"};
    for (int i = 0; i < 3; i++) begin
      expect_outcome(tags[fewer[i]], SK_UNTRACKED, 0, 0, what);
      expect_slot(tags[fewer[i]], 0, KEY_A, 8, 3, what);
      expect_slot(tags[fewer[i]], 1, KEY_B, 4, 2 - i, what);
    end
    expect_outcome(tags[fewer[3]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[fewer[3]], 0, KEY_A, 8, 2, what, 0, 0);
    expect_slot(tags[fewer[3]], 1, KEY_C, 1, 0, what, 0, 1);
    for (int i = 4; i < 6; i++) begin
      expect_outcome(tags[fewer[i]], SK_UNTRACKED, 0, 0, what);
      expect_slot(tags[fewer[i]], 0, KEY_A, 8, 5 - i, what);
      expect_slot(tags[fewer[i]], 1, KEY_C, 4, 3, what);
    end
    expect_outcome(tags[fewer[6]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[fewer[6]], 0, KEY_D, 1, 0, what, 0, 1);
    expect_slot(tags[fewer[6]], 1, KEY_C, 4, 2, what, 0, 0);

    what = {name, " software insert hit"};
    expect_sw_way(tags[soft_hit], 0, what);
    expect_slot(tags[soft_hit], 0, KEY_A, 5, 0, what, 0, 0);
    expect_slot(tags[soft_hit], 1, KEY_B, 4, 3, what, 0, 1);
    expect_outcome(tags[after_hit], SK_COUNTED, 0, 0, what);
    expect_slot(tags[after_hit], 0, KEY_C, 1, 0, what);
    expect_slot(tags[after_hit], 1, KEY_B, 4, 2, what, 0, 0);

    what = {name, " software insert miss"};
    expect_sw_way(tags[soft_miss], 1, what);
    expect_slot(tags[soft_miss], 0, KEY_A, 5, 1, what);
    expect_slot(tags[soft_miss], 1, KEY_D, 6, 0, what, 0, 0);
    expect_outcome(tags[after_miss], SK_COUNTED, 0, 0, what);
    expect_slot(tags[after_miss], 0, KEY_A, 5, 0, what, 0, 0);
    expect_slot(tags[after_miss], 1, KEY_C, 1, 0, what, 0, 1);

    what = {name, " crossing replacement"};
    expect_outcome(tags[before_cross], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[before_cross], 0, KEY_A, 4, 1, what);
    expect_slot(tags[before_cross], 1, KEY_X, 1, 0, what);
    expect_outcome(tags[cross_at], SK_CROSSING, 1, 0, what);
    expect_slot(tags[cross_at], 0, KEY_A, 4, 0, what);
    expect_freed(tags[cross_at], 1, what);
    expect_outcome(tags[after_cross], SK_COUNTED, 0, 0, what);
    expect_slot(tags[after_cross], 0, KEY_A, 4, 0, what);
    expect_slot(tags[after_cross], 1, KEY_C, 1, 0, what);
    expect_outcome(tags[rival], SK_COUNTED, 0, 0, what);
    expect_slot(tags[rival], 0, KEY_D, 1, 0, what);
    expect_slot(tags[rival], 1, KEY_C, 4, 2, what);

    what = {name, " beside reported"};
    for (int i = 0; i < 3; i++) begin
      expect_outcome(tags[beside[i]], SK_UNTRACKED, 0, 0, what);
      expect_slot(tags[beside[i]], 0, KEY_A, 3, 1, what, 1);
      expect_slot(tags[beside[i]], 1, KEY_B, 4, 2 - i, what);
    end
    expect_outcome(tags[beside[3]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[beside[3]], 0, KEY_A, 3, 0, what, 1);
    expect_slot(tags[beside[3]], 1, KEY_C, 1, 0, what);

    what = {name, " crossing refused"};
    expect_outcome(tags[cross_refused], SK_CROSSING, 1, 0, what);
    expect_slot(tags[cross_refused], 0, KEY_A, 4, 0, what);
    expect_slot(tags[cross_refused], 1, KEY_B, 1, 0, what, 1);

    what = {name, " active candidate"};
    expect_outcome(tags[active_at], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[active_at], 0, KEY_A, 2, 0, what, 0, 0);
    expect_slot(tags[active_at], 1, KEY_B, 3, 2, what, 0, 1);
    expect_claim(tags[active_at], 1, KEY_C, what);

    what = {name, " software newest"};
    expect_outcome(tags[newest[0]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[newest[0]], 0, KEY_C, 1, 0, what, 0, 1);
    expect_sw_way(tags[newest_hit], 0, what);
    expect_slot(tags[newest_hit], 0, KEY_C, 3, 0, what, 0, 0);
    expect_slot(tags[newest_hit], 1, KEY_B, 1, 0, what, 0, 0);
    expect_outcome(tags[newest[1]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[newest[1]], 0, KEY_D, 1, 0, what, 0, 1);
    expect_slot(tags[newest[1]], 1, KEY_B, 1, 0, what, 0, 0);
    expect_sw_way(tags[newest_miss], 0, what);
    expect_slot(tags[newest_miss], 0, KEY_E, 3, 0, what, 0, 0);
    expect_outcome(tags[newest[2]], SK_COUNTED, 0, 0, what);
    expect_slot(tags[newest[2]], 0, KEY_F, 1, 0, what, 0, 1);
    expect_slot(tags[newest[2]], 1, KEY_B, 1, 0, what, 0, 0);
  endtask

  function automatic void expect_claim(int tag, bit valid, logic [FP_BITS-1:0] fp, string name);
    bit ok = seen.exists(tag) && seen[tag].wrote && (seen[tag].claim.valid == valid) &&
        (!valid || (seen[tag].claim.tag == fp[SK_CLAIM_BITS-1:0]));
    report(ok, $sformatf("%s: tag %0d expected claim valid %0d tag %0x", name, tag, valid,
                         fp[SK_CLAIM_BITS-1:0]));
  endfunction

  // a take beside a counting holder starts level with it, a refusal beside an established way
  // spends the candidate, a refused source retries through the claim at its next headers, and a
  // header admitted only by the claim waits beside an established way, each item distance items
  // behind the one before
  task automatic directed_claim(int distance);
    spec_t list[$];
    int tags[$];
    int take;
    int refuse_c;
    int refuse_again;
    int kept;
    int second;
    int refuse_x;
    int claim_take;
    int claim_hit;
    int level_take;
    int level_hit;
    int spend;
    int step;
    int refill;
    int wait_at;
    int after_wait;
    int admitted_at;
    string name;
    string what;
    localparam int LIMIT = 12;
    localparam logic [FP_BITS-1:0] KEY_S = 32'h5151_0001;
    localparam logic [FP_BITS-1:0] KEY_B = 32'h6262_0002;
    localparam logic [FP_BITS-1:0] KEY_X = 32'h7373_0003;
    localparam logic [FP_BITS-1:0] KEY_C = 32'h8484_0004;
    localparam logic [FP_BITS-1:0] KEY_H = 32'h1a1a_0005;
    localparam logic [FP_BITS-1:0] KEY_T = 32'h2b2b_0006;
    localparam logic [FP_BITS-1:0] KEY_E = 32'h6f6f_000a;

    name = $sformatf("claim at distance %0d", distance);
    restart();

    // a counting holder of 4 ones at an activity of 3, a take of the free way and a miss behind it
    for (int i = 0; i < 4; i++) list.push_back(header(0, KEY_X, i, BM_BITS));
    pad(list, distance - 1);
    take = list.size();
    list.push_back(header(0, KEY_B, 8, BM_BITS));
    pad(list, distance - 1);
    refuse_c = list.size();
    list.push_back(header(0, KEY_C, 9, BM_BITS));
    pad(list, distance - 1);
    list.push_back(header(0, KEY_B, 10, BM_BITS));
    pad(list, distance - 1);
    refuse_again = list.size();
    list.push_back(header(0, KEY_C, 11, BM_BITS));
    list[$].admit = 0;
    pad(list, distance - 1);
    kept = list.size();
    list.push_back(header(0, KEY_X, 4, BM_BITS));
    list[$].admit = 0;

    // take beside a holder at an activity of 3
    pad(list, distance - 1);
    for (int i = 0; i < 4; i++) list.push_back(header(2, KEY_H, i, BM_BITS));
    pad(list, distance - 1);
    level_take = list.size();
    list.push_back(header(2, KEY_T, 8, BM_BITS));
    pad(list, distance - 1);
    level_hit = list.size();
    list.push_back(header(2, KEY_T, 9, BM_BITS));

    // refusal beside an established way, then beside a way established like the candidate
    pad(list, distance - 1);
    for (int i = 0; i < 4; i++) list.push_back(header(3, KEY_S, i, LIMIT));
    pad(list, distance - 1);
    for (int i = 0; i < 3; i++) list.push_back(header(3, KEY_B, 8 + i, LIMIT));
    pad(list, distance - 1);
    spend = list.size();
    list.push_back(header(3, KEY_X, 12, LIMIT));
    pad(list, distance - 1);
    for (int i = 0; i < 3; i++) list.push_back(header(3, KEY_B, 11 + i, LIMIT));
    pad(list, distance - 1);
    step = list.size();
    list.push_back(header(3, KEY_E, 15, LIMIT));

    // an established holder, an active holder that is not, and a source refused beside them
    pad(list, STAGES, 1);
    for (int i = 0; i < 4; i++) list.push_back(header(1, KEY_S, i, LIMIT));
    pad(list, distance - 1);
    second = list.size();
    for (int i = 0; i < 3; i++) list.push_back(header(1, KEY_B, 8 + i, LIMIT));
    pad(list, distance - 1);
    refuse_x = list.size();
    list.push_back(header(1, KEY_X, 12, LIMIT));
    pad(list, distance - 1);
    claim_take = list.size();
    list.push_back(header(1, KEY_X, 13, LIMIT));
    list[$].admit = 0;
    pad(list, distance - 1);
    claim_hit = list.size();
    list.push_back(header(1, KEY_X, 14, LIMIT));
    list[$].admit = 0;

    // a claim-only header waits beside an established way, an admitted one is refused
    pad(list, distance - 1);
    for (int i = 0; i < 4; i++) list.push_back(header(0, KEY_S, i, LIMIT));
    pad(list, distance - 1);
    for (int i = 0; i < 2; i++) list.push_back(header(0, KEY_B, 8 + i, LIMIT));
    pad(list, distance - 1);
    list.push_back(header(0, KEY_X, 12, LIMIT));
    pad(list, distance - 1);
    refill = list.size();
    list.push_back(header(0, KEY_B, 10, LIMIT));
    pad(list, distance - 1);
    wait_at = list.size();
    list.push_back(header(0, KEY_X, 13, LIMIT));
    list[$].admit = 0;
    pad(list, distance - 1);
    after_wait = list.size();
    list.push_back(header(0, KEY_S, 4, LIMIT));
    list[$].admit = 0;
    pad(list, distance - 1);
    admitted_at = list.size();
    list.push_back(header(0, KEY_X, 14, LIMIT));
    run_list(list, tags);

    what = {name, " take"};
    expect_outcome(tags[take], SK_COUNTED, 0, 0, what);
    expect_slot(tags[take], 0, KEY_X, 4, 1, what, 0, 0);
    expect_slot(tags[take], 1, KEY_B, 1, 1, what, 0, 1);
    expect_outcome(tags[refuse_c], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[refuse_c], 0, KEY_X, 4, 1, what, 0, 0);
    expect_slot(tags[refuse_c], 1, KEY_B, 1, 0, what, 0, 1);
    expect_claim(tags[refuse_c], 1, KEY_C, what);
    expect_outcome(tags[refuse_again], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[refuse_again], 0, KEY_X, 4, 1, what, 0, 0);
    expect_slot(tags[refuse_again], 1, KEY_B, 2, 0, what, 0, 1);
    expect_claim(tags[refuse_again], 1, KEY_C, what);
    expect_outcome(tags[kept], SK_COUNTED, 0, 0, what);
    expect_slot(tags[kept], 0, KEY_X, 5, 2, what, 0, 0);

    what = {name, " refusal"};
    expect_outcome(tags[second], SK_COUNTED, 0, 0, what);
    expect_slot(tags[second], 0, KEY_S, 4, 1, what, 0, 0);
    expect_slot(tags[second], 1, KEY_B, 1, 1, what, 0, 1);
    expect_claim(tags[second], 0, '0, what);
    expect_outcome(tags[refuse_x], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[refuse_x], 0, KEY_S, 4, 1, what, 0, 0);
    expect_slot(tags[refuse_x], 1, KEY_B, 3, 0, what, 0, 1);
    expect_claim(tags[refuse_x], 1, KEY_X, what);
    expect_outcome(tags[claim_take], SK_COUNTED, 0, 0, what);
    expect_slot(tags[claim_take], 0, KEY_S, 4, 0, what, 0, 0);
    expect_slot(tags[claim_take], 1, KEY_X, 1, 0, what, 0, 1);
    expect_claim(tags[claim_take], 0, '0, what);
    expect_outcome(tags[claim_hit], SK_COUNTED, 0, 0, what);
    expect_slot(tags[claim_hit], 1, KEY_X, 2, 1, what, 0, 1);

    what = {name, " level take"};
    expect_outcome(tags[level_take], SK_COUNTED, 0, 0, what);
    expect_slot(tags[level_take], 0, KEY_H, 4, 1, what, 0, 0);
    expect_slot(tags[level_take], 1, KEY_T, 1, 1, what, 0, 1);
    expect_outcome(tags[level_hit], SK_COUNTED, 0, 0, what);
    expect_slot(tags[level_hit], 0, KEY_H, 4, 1, what, 0, 0);
    expect_slot(tags[level_hit], 1, KEY_T, 2, 2, what, 0, 1);

    what = {name, " refusal cost"};
    expect_outcome(tags[spend], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[spend], 0, KEY_S, 4, 1, what, 0, 0);
    expect_slot(tags[spend], 1, KEY_B, 3, 0, what, 0, 1);
    expect_claim(tags[spend], 1, KEY_X, what);
    expect_outcome(tags[step], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[step], 0, KEY_S, 4, 0, what, 0, 0);
    expect_slot(tags[step], 1, KEY_B, 6, 3, what, 0, 1);
    expect_claim(tags[step], 1, KEY_E, what);

    what = {name, " claim wait"};
    expect_slot(tags[refill], 1, KEY_B, 3, 1, what, 0, 1);
    expect_claim(tags[refill], 1, KEY_X, what);
    expect_outcome(tags[wait_at], SK_UNTRACKED, 0, 0, what);
    expect_writes(tags[wait_at], tags[wait_at], 0, what);
    expect_outcome(tags[after_wait], SK_COUNTED, 0, 0, what);
    expect_slot(tags[after_wait], 0, KEY_S, 5, 2, what, 0, 0);
    expect_slot(tags[after_wait], 1, KEY_B, 3, 1, what, 0, 1);
    expect_claim(tags[after_wait], 1, KEY_X, what);
    expect_outcome(tags[admitted_at], SK_UNTRACKED, 0, 0, what);
    expect_slot(tags[admitted_at], 1, KEY_B, 3, 0, what, 0, 1);
    expect_claim(tags[admitted_at], 1, KEY_X, what);
  endtask

  // a reported slot is hit across windows by counted and uncounted headers, restamped once per
  // window and freed by a retry
  task automatic directed_reported(int distance);
    spec_t list[$];
    int tags[$];
    int at[7];
    string name;
    localparam logic [FP_BITS-1:0] KEY = 32'h0bad_f00d;
    localparam bit COUNTED[7] = '{1, 1, 0, 0, 1, 0, 1};
    localparam bit WINDOW_END[7] = '{0, 1, 0, 1, 0, 0, 0};
    localparam sk_outcome_e OUTCOME[7] = '{
        SK_CROSSING,
        SK_REPORTED,
        SK_REPORTED,
        SK_REPORTED,
        SK_REPORTED,
        SK_SKIPPED,
        SK_UNTRACKED
    };
    localparam int WRITES[7] = '{1, 1, 0, 1, 1, 0, 0};

    name = $sformatf("reported at distance %0d", distance);
    restart();
    for (int i = 0; i < 7; i++) begin
      if (i != 0) pad(list, distance - 1);
      at[i] = list.size();
      list.push_back(header(1, KEY, i, 1));
      list[$].admit = i == 0;
      list[$].counted = COUNTED[i];
      list[$].can_insert = i == 4;
      list[$].window_end = WINDOW_END[i];
    end
    list.push_back(software(OP_SK_READ, 1, KEY, '0));
    run_list(list, tags);
    for (int i = 0; i < 7; i++) begin
      expect_outcome(tags[at[i]], OUTCOME[i], OUTCOME[i] inside {SK_CROSSING, SK_REPORTED},
                     OUTCOME[i] == SK_REPORTED, $sformatf("%s item %0d", name, i));
      expect_writes(tags[at[i]], tags[at[i]], WRITES[i], $sformatf("%s item %0d", name, i));
    end
    expect_read(tags[$], RES_NOT_FOUND, 0, 0, 0, '0, name);
  endtask

  // every miss needs admission, free ways included
  task automatic directed_every_miss(int distance);
    spec_t list[$];
    int tags[$];
    int at[7];
    string name;
    localparam logic [FP_BITS-1:0] KEY_B = 32'hb0b0_0001;
    localparam logic [FP_BITS-1:0] KEY_C = 32'hc0c0_0002;
    localparam logic [FP_BITS-1:0] KEY_D = 32'hd0d0_0003;
    localparam logic [FP_BITS-1:0] KEYS[7] = '{KEY_B, KEY_B, KEY_C, KEY_C, KEY_B, KEY_D, KEY_D};
    localparam bit ADMIT[7] = '{0, 1, 0, 1, 0, 0, 1};

    name = $sformatf("every miss at distance %0d", distance);
    restart();
    for (int i = 0; i < 7; i++) begin
      if (i != 0) pad(list, distance - 1);
      at[i] = list.size();
      list.push_back(header(2, KEYS[i], 3 + i, BM_BITS));
      list[$].admit = ADMIT[i];
      list[$].window_end = i == 5;
    end
    pad(list, STAGES);
    list.push_back(software(OP_SK_READ, 2, KEY_B, '0));
    list.push_back(software(OP_SK_READ, 2, KEY_C, '0));
    list.push_back(software(OP_SK_READ, 2, KEY_D, '0));
    run_list(list, tags);
    expect_outcome(tags[at[0]], SK_UNTRACKED, 0, 0, name);
    expect_outcome(tags[at[1]], SK_COUNTED, 0, 0, name);
    expect_outcome(tags[at[2]], SK_UNTRACKED, 0, 0, name);
    expect_outcome(tags[at[3]], SK_COUNTED, 0, 0, name);
    expect_outcome(tags[at[4]], SK_COUNTED, 0, 0, name);
    expect_outcome(tags[at[5]], SK_UNTRACKED, 0, 0, name);
    expect_outcome(tags[at[6]], SK_COUNTED, 0, 0, name);
    expect_writes(tags[at[0]], tags[at[6]], 4, name);
    expect_read(tags[$-2], RES_NOT_FOUND, 0, 0, 0, '0, name);
    expect_read(tags[$-1], RES_NOT_FOUND, 0, 0, 0, '0, name);
    expect_read(tags[$], RES_OK, 0, 1, 0, bits_from(9, 9), name);
  endtask

  // a reported slot with an old stamp is held and spared by an admitted miss, which is refused
  // beside it because the other way is active, and two reported ways take no miss at all
  task automatic directed_victim(int distance);
    spec_t list[$];
    int tags[$];
    int at[5];
    string name;
    localparam logic [FP_BITS-1:0] KEY_A = 32'ha1a1_0001;
    localparam logic [FP_BITS-1:0] KEY_B = 32'hb2b2_0002;
    localparam logic [FP_BITS-1:0] KEY_C = 32'hc3c3_0003;
    localparam logic [FP_BITS-1:0] KEY_D = 32'hd4d4_0004;
    localparam logic [FP_BITS-1:0] KEY_E = 32'he5e5_0005;
    localparam logic [FP_BITS-1:0] KEY_F = 32'hf6f6_0006;

    name = $sformatf("victim at distance %0d", distance);
    restart();
    report_source(list, 3, KEY_A, 0);
    for (int i = 0; i < 4; i++) begin
      pad(list, distance - 1);
      if (i == 0) at[0] = list.size();
      list.push_back(header(3, KEY_B, i, BM_BITS));
      list[$].window_end = i == 0;
    end
    pad(list, distance - 1);
    at[1] = list.size();
    list.push_back(header(3, KEY_D, 7, BM_BITS));
    pad(list, distance - 1);
    at[2] = list.size();
    list.push_back(header(3, KEY_A, 8, BM_BITS));
    list[$].admit = 0;
    list[$].can_insert = 0;
    pad(list, distance - 1);
    at[3] = list.size();
    list.push_back(header(3, KEY_E, 9, BM_BITS));
    list[$].window_end = 1;

    report_source(list, 2, KEY_A, 0);
    report_source(list, 2, KEY_C, 4);
    pad(list, distance - 1);
    at[4] = list.size();
    list.push_back(header(2, KEY_F, 9, BM_BITS));

    pad(list, STAGES);
    list.push_back(software(OP_SK_READ, 3, KEY_A, '0));
    list.push_back(software(OP_SK_READ, 3, KEY_E, '0));
    list.push_back(software(OP_SK_READ, 3, KEY_D, '0));
    list.push_back(software(OP_SK_READ, 2, KEY_C, '0));
    run_list(list, tags);
    expect_outcome(tags[at[0]], SK_COUNTED, 0, 0, name);
    expect_outcome(tags[at[1]], SK_UNTRACKED, 0, 0, {name, " refused"});
    expect_writes(tags[at[1]], tags[at[1]], 1, {name, " refused"});
    expect_outcome(tags[at[2]], SK_REPORTED, 1, 1, name);
    expect_writes(tags[at[2]], tags[at[2]], 1, {name, " restamp"});
    expect_outcome(tags[at[3]], SK_COUNTED, 0, 0, name);
    expect_outcome(tags[at[4]], SK_UNTRACKED, 0, 0, {name, " both reported"});
    expect_writes(tags[at[4]], tags[at[4]], 0, {name, " both reported"});
    expect_read(tags[$-2], RES_OK, 1, 1, 0, bits_from(9, 9), name);
    expect_read(tags[$-1], RES_NOT_FOUND, 0, 0, 0, '0, name);
    expect_read(tags[$], RES_OK, 1, 3, 1, bits_from(4, 6), name);
  endtask

  // software inserts skip admission and choose their way like headers
  task automatic directed_software(int distance);
    spec_t list[$];
    int tags[$];
    int at[4];
    string name;
    localparam logic [FP_BITS-1:0] KEY_A = 32'h5a5a_0001;
    localparam logic [FP_BITS-1:0] KEY_B = 32'h5b5b_0002;
    localparam logic [FP_BITS-1:0] KEY_C = 32'h5c5c_0003;

    name = $sformatf("software at distance %0d", distance);
    restart();
    report_source(list, 0, KEY_A, 0);
    list.push_back(header(0, KEY_C, 4, BM_BITS));
    list[$].window_end = 1;
    pad(list, distance - 1);
    at[0] = list.size();
    list.push_back(software(OP_SK_INSERT, 0, KEY_B, bits_from(0, 9)));
    list[$].admit = 0;
    pad(list, STAGES + 1, 1);
    list.push_back(header(0, KEY_C, 5, BM_BITS));
    pad(list, distance - 1);
    at[1] = list.size();
    list.push_back(software(OP_SK_INSERT, 0, KEY_A, bits_from(10, 12)));
    list[$].admit = 0;
    pad(list, distance - 1);
    at[2] = list.size();
    list.push_back(header(0, KEY_A, 13, BM_BITS));
    list[$].admit = 0;
    pad(list, STAGES);
    list.push_back(software(OP_SK_READ, 0, KEY_A, '0));
    list.push_back(software(OP_SK_READ, 0, KEY_B, '0));
    run_list(list, tags);
    report(seen.exists(tags[at[0]]) && (seen[tags[at[0]]].sw_resp.way == 2'd1),
           {name, ": insert without admission takes way 1"});
    report(seen.exists(tags[at[1]]) && (seen[tags[at[1]]].sw_resp.way == 2'd0),
           {name, ": insert over the reported slot takes way 0"});
    expect_outcome(tags[at[2]], SK_COUNTED, 0, 0, name);
    expect_read(tags[$-1], RES_OK, 0, 4, 0, bits_from(10, 13), name);
    expect_read(tags[$], RES_NOT_FOUND, 0, 0, 0, '0, name);
  endtask

  // a reported slot is retired by the age rule and dropped by an overdue set
  task automatic directed_retire(int distance);
    spec_t list[$];
    int tags[$];
    int at[4];
    string name;
    spec_t scan;
    localparam logic [FP_BITS-1:0] KEY_A = 32'h7e7e_0001;
    localparam logic [FP_BITS-1:0] KEY_B = 32'h2e7e_0002;

    scan = bubble();
    scan.bubble = 0;
    scan.kind = ITEM_SCAN;
    name = $sformatf("retire at distance %0d", distance);

    // ages held at zero so that only the stamp age counts, with the reported slot in way 1
    restart();
    hold_ages = 1;
    list.push_back(header(0, KEY_B, 9, BM_BITS));
    report_source(list, 0, KEY_A, 0);
    for (int i = 0; i < 128; i++) begin
      list.push_back(bubble());
      list[$].window_end = 1;
    end
    list.push_back(header(0, KEY_B, 3, BM_BITS));
    pad(list, distance - 1);
    at[0] = list.size();
    list.push_back(header(0, KEY_A, 4, BM_BITS));
    list[$].admit = 0;
    list.push_back(header(0, KEY_B, 6, BM_BITS));
    pad(list, distance - 1);
    at[1] = list.size();
    list.push_back(scan);
    pad(list, distance - 1);
    at[2] = list.size();
    list.push_back(header(0, KEY_A, 5, BM_BITS));
    list[$].admit = 0;
    run_list(list, tags);
    hold_ages = 0;
    expect_outcome(tags[at[0]], SK_UNTRACKED, 0, 0, {name, " aged"});
    expect_writes(tags[at[0]], tags[at[0]], 0, {name, " aged"});
    expect_writes(tags[at[1]], tags[at[1]], 1, {name, " scan"});
    expect_outcome(tags[at[2]], SK_UNTRACKED, 0, 0, {name, " retired"});

    // restamped every window until the set turns overdue
    restart();
    list.delete();
    report_source(list, 2, KEY_A, 0);
    for (int i = 0; i < 127; i++) begin
      list.push_back(header(2, KEY_A, 3, BM_BITS));
      list[$].can_insert = 0;
      list[$].window_end = 1;
    end
    pad(list, distance - 1);
    at[3] = list.size();
    list.push_back(header(2, KEY_A, 4, BM_BITS));
    list[$].admit = 0;
    list[$].window_end = 1;
    run_list(list, tags);
    expect_outcome(tags[at[3]-distance], SK_REPORTED, 1, 1, {name, " restamped"});
    expect_writes(tags[at[3]-distance], tags[at[3]-distance], 1, {name, " restamped"});
    expect_outcome(tags[at[3]], SK_UNTRACKED, 0, 0, {name, " overdue"});
  endtask

  // random items in phases, with resets of one to three cycles in mid-traffic
  task automatic random_run();
    bit starve;
    restart();
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if ((c % PHASE_CYCLES) == 0) begin
        starve = (STARVE_LAST_PHASE != 0) ? (c >= RANDOM_CYCLES - PHASE_CYCLES) : (draw(4) == 0);
        phase = random_phase(starve);
        threshold = THRESHOLDS[draw(8)];
      end
      if (chance(1)) threshold = THRESHOLDS[draw(8)];
      if ((c % (RANDOM_CYCLES / 5)) == 0) begin
        if (c != 0) restart((c <= 2 * (RANDOM_CYCLES / 5)) ? 1 : c / (RANDOM_CYCLES / 5) - 1);
      end
      step(random_spec());
    end
    drain();
  endtask

  initial begin
    void'($value$plusargs("seed=%d", rng));
    if (rng == 0) rng = 1;
    for (int k = 0; k < STAGES; k++) begin
      pipe[k] = make_stage(bubble());
    end
    sw_cmd = '0;
    s7_threshold = '0;
    s8_threshold = '0;
    s8_listed = 1'b0;
    s8_can_insert = 1'b0;

    directed_rollover();
    directed_crossing();
    directed_retry();
    directed_bit_set();
    directed_admission();
    directed_scan();
    for (int distance = 1; distance <= RAM_DISTANCE; distance++) begin
      directed_reported(distance);
      directed_every_miss(distance);
      directed_victim(distance);
      directed_software(distance);
      directed_retire(distance);
    end
    for (int distance = 1; distance <= ACTIVITY_DISTANCE; distance++) begin
      directed_activity(distance);
      directed_claim(distance);
    end
    random_run();

    check_coverage();
    report(model.undefined_reads == 0, $sformatf(
           "%0d reads of rows before initialization", model.undefined_reads));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "sketch mismatches");
    end
    $finish;
  end

endmodule
