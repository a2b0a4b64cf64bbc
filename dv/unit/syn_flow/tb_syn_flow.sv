module tb_syn_flow;
  import shm_syn_pkg::*;
  import tb_random_pkg::*;
  import tb_syn_flow_pkg::*;

  localparam int INFO_DELAY = STAGE_MAC - STAGE_READ;
  localparam int OUT_DELAY = STAGE_WRITE - STAGE_READ;
  localparam int DISTANCES = 6;
  localparam int HISTORY = DISTANCES + 1;
  localparam int REPORT_LIMIT = 20;
  localparam int PHASE_CYCLES = 2_000;
  localparam int RESETS = 4;
  localparam int POOL_MAX = 48;
  localparam int RANDOM_CYCLES = 60_000;
`ifdef SHM_SYN_SIZE_FORMAL
  localparam int SET_POOL[4] = '{0, 0, 0, 0};
`else
  localparam int SET_POOL[4] = '{0, 1, 2, SETS - 1};
`endif
  localparam int DISTANCE_MIN_HITS = 20;

  typedef struct {
    bit           valid;
    flow_item_t   item;
    flow_expect_t wanted;
  } slot_t;

  typedef struct {
    logic [HASH_W-1:0] hash;
    logic [31:0]       cookie;
    bit                ipv4;
  } flow_t;

  typedef struct {
    int density;
    int pool;
    int protect_pct;
    int learn_pct;
    int valid_pct;
    int fin_pct;
    int sw_pct;
    int scan_pct;
    int unprotected_pct;
    int ms_step_pct;
    int grace_pct;
  } phase_t;

  logic                           clk;
  logic                           rst_n;
  logic                           valid;
  item_ctx_t                      ctx;
  logic                           lookup;
  logic       [       HASH_W-1:0] flow_hash;
  item_info_t                     info;
  logic       [       HASH_W-1:0] mac;
  logic       [    TIMEOUT_W-1:0] handshake_ms;
  logic       [    TIMEOUT_W-1:0] idle_ms;
  logic       [    TIMEOUT_W-1:0] close_ms;
  logic                           out_valid;
  decision_t                      decision;
  logic       [RECS_PER_ITEM-1:0] rec_valid;
  record_t    [RECS_PER_ITEM-1:0] rec;
  logic       [RECS_PER_ITEM-1:0] rec_tuple;
  logic                           sw_done;
  sw_resp_t                       sw_resp;
  logic                           refused;
  logic                           occupancy_inc;
  logic       [          WAY_W:0] occupancy_dec;

  shm_syn_flow dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_valid        (valid),
      .i_ctx          (ctx),
      .i_lookup       (lookup),
      .i_flow_hash    (flow_hash),
      .i_info         (info),
      .i_mac          (mac),
      .i_handshake_ms (handshake_ms),
      .i_idle_ms      (idle_ms),
      .i_close_ms     (close_ms),
      .o_valid        (out_valid),
      .o_decision     (decision),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .o_rec_tuple    (rec_tuple),
      .o_sw_done      (sw_done),
      .o_sw_resp      (sw_resp),
      .o_refused      (refused),
      .o_occupancy_inc(occupancy_inc),
      .o_occupancy_dec(occupancy_dec)
  );

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  flow_model model = new();
  slot_t pipe[OUT_DELAY+1];
  int changed_history[HISTORY][$];
  int cycle = 0;
  int passed = 0;
  int failed = 0;
  longint unsigned seed_value = 64'h5359_4e46_4c4f_0001;

  // sampled context
  logic [MS_BITS-1:0] now_ms = 32'd1000;
  logic [SLOT_BITS-1:0] slot = '0;
  logic [SEQ_W-1:0] seq = '0;
  logic grace = 1'b0;
  // handshake, idle and close timeouts
  logic [TIMEOUT_W-1:0] timeouts[3] = '{31'd40, 31'd80, 31'd30};
  phase_t phase;
  flow_t flows[POOL_MAX];

  // what the run reached
  int case_hits[CASE_COUNT];
  int cell_hits[8][8];
  int distance_hits[DISTANCES+1];
  int items = 0;

  function automatic void report(bit ok, string text);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, text);
    end
  endfunction

  // junk on the inputs of empty stages
  function automatic logic [255:0] noise();
    return {draw64(), draw64(), draw64(), draw64()};
  endfunction

  // flow hashes with chosen sets in every sub-table
  function automatic logic [HASH_W-1:0] hash_of(int sets[SUBTABLES], logic [HASH_W-1:0] upper);
    logic [HASH_W-1:0] hash;
    hash = upper << (SET_BITS * SUBTABLES);
    for (int t = 0; t < SUBTABLES; t++) begin
      hash |= HASH_W'(sets[t]) << (SET_BITS * t);
    end
    return hash;
  endfunction

  // flow n has its own fingerprint in every sub-table, also at the formal size
  function automatic flow_t new_flow(int n, int sets[SUBTABLES]);
    flow_t flow;
    logic [HASH_W-1:0] upper;
    upper = (draw64() << 8) | 64'(n & 8'hff);
    if (SETS == 1) upper = (draw64() << 16) | 64'(16'h5a00 + n);
    flow.hash   = hash_of(sets, upper);
    flow.cookie = 32'(draw64());
    flow.ipv4   = chance(50);
    return flow;
  endfunction

  function automatic void pool_flows(int spread);
    int sets[SUBTABLES];
    for (int n = 0; n < POOL_MAX; n++) begin
      for (int t = 0; t < SUBTABLES; t++) sets[t] = SET_POOL[draw(spread)];
      flows[n] = new_flow(n, sets);
    end
  endfunction

  function automatic item_ctx_t context_of(item_kind_e kind);
    item_ctx_t c = '0;
    c.kind = kind;
    c.ms = now_ms;
    c.slot = slot;
    c.grace = grace;
    c.seq = seq;
    return c;
  endfunction

  function automatic flow_item_t base_item(item_kind_e kind);
    flow_item_t it;
    it.ctx = context_of(kind);
    it.lookup = 1'b0;
    it.hash = draw64();
    it.info = '0;
    it.info.row = ROW_NONE;
    it.mac = draw64();
    it.handshake_ms = timeouts[0];
    it.idle_ms = timeouts[1];
    it.close_ms = timeouts[2];
    return it;
  endfunction

  // a protected header of flow f; the cookie is valid when asked
  function automatic flow_item_t header(int f, row_e row, mode_e mode, bit fin = 0,
                                        bit cookie_ok = 1, bit ack_bearing = 1);
    flow_item_t it = base_item(ITEM_HDR);
    it.lookup = 1'b1;
    it.hash = flows[f].hash;
    it.info.row = row;
    it.info.outbound = row >= ROW_OUT_SYNACK;
    it.info.lookup = 1'b1;
    it.info.mode = mode;
    it.info.service = SVC_W'(draw(SERVICES));
    it.info.learning = mode == MODE_LEARN || (mode == MODE_PROTECT && grace);
    it.info.mac_needed = mode == MODE_PROTECT && (row == ROW_IN_SYN || row == ROW_IN_ACK);
    it.info.fin = fin;
    it.info.ack_bearing = (row == ROW_IN_ACK) || (row == ROW_OUT_OTHER && ack_bearing);
    it.info.ipv4 = flows[f].ipv4;
    it.info.seq = 32'(draw64());
    it.info.cookie_rx = flows[f].cookie;
    it.info.syn_options = options_t'(8'(draw(256)));
    it.info.adv_mss = 16'(draw64());
    it.info.adv_wscale = WSCALE_W'(draw(15));
    it.info.open_mss = 16'(draw64());
    if (row == ROW_IN_ACK) begin
      it.mac[MAC_BITS-1:0] = it.info.cookie_rx[MAC_BITS-1:0] ^
          (cookie_ok ? '0 : MAC_BITS'(1 + draw(32'h7f_fffe)));
    end
    return it;
  endfunction

  function automatic flow_item_t unprotected(bit spoofed);
    flow_item_t it = base_item(ITEM_HDR);
    it.info.spoofed = spoofed;
    it.info.seq = 32'(draw64());
    return it;
  endfunction

  function automatic flow_item_t software(int f, sw_op_e op, bit learned = 0);
    flow_item_t it = base_item(ITEM_SW);
    it.lookup = 1'b1;
    it.hash = flows[f].hash;
    it.info.lookup = 1'b1;
    it.info.ipv4 = flows[f].ipv4;
    it.info.sw_op = op;
    it.info.sw_learned = learned;
    it.info.sw_value = 32'(draw64());
    return it;
  endfunction

  function automatic flow_item_t scan_op(int position, bit clear);
    flow_item_t it = base_item(ITEM_SCAN);
    it.ctx.maint_pos = SCAN_POS_W'(position);
    it.ctx.clear = clear;
    return it;
  endfunction

  function automatic flow_item_t init_op(int set);
    flow_item_t it = base_item(ITEM_INIT);
    it.ctx.maint_pos = SCAN_POS_W'(set);
    return it;
  endfunction

  // outputs of an item at S21
  function automatic string record_text(record_t r);
    return $sformatf(
        "kind %0d cause %0d sub %0d set %0d way %0d state %02h ms %0d fp %0h value %08h expiry %0d",
        r.kind,
        r.cause,
        r.subtable,
        r.set,
        r.way,
        r.state,
        r.ms,
        r.fp,
        r.value,
        r.expiry
    );
  endfunction

  function automatic string decision_text(decision_t d);
    return $sformatf(
        "action %0d reason %0d column %0d value %08h mss %0d wscale %0d sack %0d",
        d.action,
        d.reason,
        d.column,
        d.value,
        d.mss,
        d.wscale,
        d.sack_ok
    );
  endfunction

  function automatic void check_slot(slot_t s);
    record_t seen[$];
    bit seen_tuple[$];
    record_t expected;
    int delta;
    string name;

    for (int r = 0; r < RECS_PER_ITEM; r++) begin
      if (rec_valid[r]) begin
        seen.push_back(rec[r]);
        seen_tuple.push_back(rec_tuple[r]);
      end
    end

    if (!s.valid) begin
      report(
          !out_valid && seen.size() == 0 && !sw_done && !refused && !occupancy_inc &&
                 occupancy_dec == '0,
          "outputs valid with no item at S21");
      return;
    end

    name = $sformatf(
        "item kind %0d row %0d column %0d hash %016h",
        s.item.ctx.kind,
        s.wanted.row,
        s.wanted.column,
        s.item.hash
    );
    report(out_valid, {name, ": o_valid low"});
    if (s.wanted.check_decision) begin
      report(decision == s.wanted.decision, $sformatf(
             "%s: decision expected %s seen %s",
             name,
             decision_text(
                 s.wanted.decision
             ),
             decision_text(
                 decision
             )
             ));
    end

    report(seen.size() == s.wanted.recs.size(), $sformatf(
           "%s: %0d records expected, %0d seen", name, s.wanted.recs.size(), seen.size()));
    for (int r = 0; r < seen.size() && r < s.wanted.recs.size(); r++) begin
      expected = s.wanted.recs[r];
      report(seen[r] == expected && seen_tuple[r] == s.wanted.tuple[r], $sformatf(
             "%s: record %0d expected %s tuple %0d seen %s tuple %0d",
             name,
             r,
             record_text(
                 expected
             ),
             s.wanted.tuple[r],
             record_text(
                 seen[r]
             ),
             seen_tuple[r]
             ));
    end

    report(sw_done == s.wanted.sw_done, $sformatf("%s: sw done %0d", name, sw_done));
    if (s.wanted.sw_done) begin
      report(sw_resp.result == s.wanted.sw_resp.result, $sformatf(
             "%s: sw result expected %0d seen %0d", name, s.wanted.sw_resp.result, sw_resp.result));
      if (s.wanted.sw_place_checked) begin
        report(
            sw_resp.subtable == s.wanted.sw_resp.subtable &&
                   sw_resp.set == s.wanted.sw_resp.set && sw_resp.way == s.wanted.sw_resp.way,
            $sformatf(
            "%s: sw place expected %0d %0d %0d seen %0d %0d %0d",
            name,
            s.wanted.sw_resp.subtable,
            s.wanted.sw_resp.set,
            s.wanted.sw_resp.way,
            sw_resp.subtable,
            sw_resp.set,
            sw_resp.way
            ));
      end
      if (s.wanted.sw_entry_checked) begin
        report(sw_resp.entry == s.wanted.sw_resp.entry, $sformatf(
               "%s: sw entry expected %0h seen %0h", name, s.wanted.sw_resp.entry, sw_resp.entry));
      end
    end

    report(refused == s.wanted.refused, $sformatf("%s: refused %0d", name, refused));
    if (s.item.ctx.kind != ITEM_INIT) begin
      delta = int'(occupancy_inc) - int'(occupancy_dec);
      report(delta == s.wanted.occupancy_delta, $sformatf(
             "%s: occupancy change expected %0d seen %0d", name, s.wanted.occupancy_delta, delta));
    end
  endfunction

  // forwarding distance of the youngest older item that changed a set this item reads
  function automatic void tally(flow_expect_t e);
    int youngest;
    youngest = 0;
    for (int d = HISTORY - 1; d >= 1; d--) begin
      foreach (changed_history[d][k]) begin
        foreach (e.read[r]) begin
          if (changed_history[d][k] == e.read[r]) youngest = d;
        end
      end
    end
    if (youngest >= 1 && youngest <= DISTANCES) distance_hits[youngest]++;
    foreach (e.cases[k]) case_hits[e.cases[k]]++;
    if (e.row >= 0 && e.column >= 0) cell_hits[e.row][e.column]++;
  endfunction

  // one cycle: the outputs of the item at S21 are checked, then the next item enters S17
  task automatic step(bit present, flow_item_t it, bit reset = 0);
    slot_t s;
    @(negedge clk);
    cycle++;

    for (int k = OUT_DELAY; k > 0; k--) pipe[k] = pipe[k-1];
    for (int d = HISTORY - 1; d > 0; d--) changed_history[d] = changed_history[d-1];
    changed_history[0] = {};
    if (rst_n) check_slot(pipe[OUT_DELAY]);

    s.valid = present && !reset;
    s.item  = it;
    if (s.valid) begin
      it.ctx.seq = seq;
      s.item = it;
      s.wanted = model.step(it);
      tally(s.wanted);
      changed_history[0] = s.wanted.changed;
      seq++;
      items++;
    end
    pipe[0] = s;

    if (reset) begin
      for (int k = 0; k <= OUT_DELAY; k++) pipe[k].valid = 0;
      for (int d = 0; d < HISTORY; d++) changed_history[d] = {};
      model.reset();
    end

    rst_n = !reset;
    valid = pipe[0].valid;
    ctx = pipe[0].valid ? pipe[0].item.ctx : item_ctx_t'(noise());
    lookup = pipe[0].valid && pipe[0].item.lookup;
    flow_hash = pipe[0].valid ? pipe[0].item.hash : draw64();
    if (pipe[INFO_DELAY].valid) begin
      info = pipe[INFO_DELAY].item.info;
      mac = pipe[INFO_DELAY].item.mac;
      handshake_ms = pipe[INFO_DELAY].item.handshake_ms;
      idle_ms = pipe[INFO_DELAY].item.idle_ms;
      close_ms = pipe[INFO_DELAY].item.close_ms;
    end else begin
      // the timeouts keep their values, because the top holds them stable from S19 to S20
      info = item_info_t'(noise());
      mac  = draw64();
    end
  endtask

  task automatic put(flow_item_t it);
    step(1, it);
  endtask

  task automatic idle(int cycles);
    flow_item_t none;
    none = base_item(ITEM_HDR);
    for (int c = 0; c < cycles; c++) step(0, none);
  endtask

  task automatic drain();
    idle(OUT_DELAY + 2);
  endtask

  task automatic tick(int ms);
    now_ms += MS_BITS'(ms);
  endtask

  // reset, then the init ops over every set as the age unit sends them
  task automatic restart(int cycles);
    flow_item_t none;
    none = base_item(ITEM_HDR);
    for (int c = 0; c < cycles; c++) step(0, none, 1);
    for (int s = 0; s < SETS; s++) put(init_op(s));
    drain();
  endtask

  task automatic scan_pass(bit clear);
    for (int p = 0; p < SCAN_OPS; p++) put(scan_op(p, clear));
    drain();
  endtask

  function automatic void same_sets(int f, int sets[SUBTABLES]);
    flows[f] = new_flow(f, sets);
  endfunction

  // handshake of flow f, with d - 1 idle cycles between its steps
  task automatic handshake(int f, int d);
    put(header(f, ROW_IN_SYN, MODE_PROTECT));
    idle(d - 1);
    put(header(f, ROW_IN_ACK, MODE_PROTECT));
    idle(d - 1);
    put(header(f, ROW_OUT_SYNACK, MODE_PROTECT));
    idle(d - 1);
  endtask

  // two items of one flow, and of flows that share its sets, at every distance
  task automatic directed_distance();
    int sets[SUBTABLES] = '{SET_POOL[1], SET_POOL[1], SET_POOL[1], SET_POOL[1]};
    for (int n = 0; n < 8; n++) same_sets(n, sets);
    for (int d = 1; d <= DISTANCES; d++) begin
      handshake(0, d);
      put(header(0, ROW_IN_ACK, MODE_PROTECT, 1));
      idle(d - 1);
      put(header(0, ROW_OUT_OTHER, MODE_PROTECT, 1));
      idle(d - 1);
      put(header(0, ROW_IN_ACK, MODE_PROTECT));
      idle(d - 1);
      put(software(0, OP_READ));
      idle(d - 1);
      put(software(0, OP_DELETE));
      idle(d - 1);
      put(software(0, OP_READ));
      idle(d - 1);
      put(header(1, ROW_IN_ACK, MODE_PROTECT));
      idle(d - 1);
      put(header(1, ROW_IN_RST, MODE_PROTECT));
      idle(d - 1);
      put(header(1, ROW_IN_ACK, MODE_PROTECT));
      idle(d - 1);
      put(header(2, ROW_OUT_OTHER, MODE_LEARN));
      idle(d - 1);
      put(header(3, ROW_OUT_OTHER, MODE_LEARN));
      idle(d - 1);
      put(software(2, OP_DELETE));
      idle(d - 1);
      put(software(1, OP_DELETE));
      idle(d - 1);
      put(software(3, OP_DELETE));
      drain();
    end
  endtask

  // a whole connection with every header back to back, closed by fin from both sides
  task automatic directed_chain();
    int sets[SUBTABLES] = '{SET_POOL[2], SET_POOL[0], SET_POOL[3], SET_POOL[1]};
    same_sets(4, sets);
    put(header(4, ROW_IN_SYN, MODE_PROTECT));
    put(header(4, ROW_IN_ACK, MODE_PROTECT));
    put(header(4, ROW_IN_ACK, MODE_PROTECT));
    put(header(4, ROW_OUT_SYNACK, MODE_PROTECT));
    put(header(4, ROW_OUT_SYNACK, MODE_PROTECT));
    put(header(4, ROW_IN_ACK, MODE_PROTECT));
    put(header(4, ROW_OUT_OTHER, MODE_PROTECT));
    put(header(4, ROW_IN_SYN, MODE_PROTECT));
    put(header(4, ROW_IN_ACK, MODE_PROTECT, 1));
    put(header(4, ROW_OUT_OTHER, MODE_PROTECT, 1));
    put(header(4, ROW_IN_ACK, MODE_PROTECT));
    put(header(4, ROW_IN_SYN, MODE_PROTECT));
    put(header(4, ROW_IN_SYN, MODE_BYPASS));
    put(header(4, ROW_OUT_RST, MODE_PROTECT));
    flows[4].cookie = 32'(draw64());
    put(header(4, ROW_IN_ACK, MODE_PROTECT));
    put(header(4, ROW_IN_RST, MODE_PROTECT));
    put(header(4, ROW_IN_ACK, MODE_PROTECT));
    put(header(4, ROW_OUT_SYNACK, MODE_PROTECT));
    put(header(4, ROW_OUT_RST, MODE_PROTECT));
    put(header(4, ROW_OUT_OTHER, MODE_PROTECT));
    put(header(4, ROW_IN_RST, MODE_PROTECT));
    put(header(4, ROW_IN_OTHER, MODE_PROTECT));
    put(header(4, ROW_OUT_SYNACK, MODE_PROTECT));
    put(header(4, ROW_IN_RST, MODE_PROTECT));
    put(header(4, ROW_IN_SYN, MODE_PROTECT));
    put(header(4, ROW_IN_ACK, MODE_PROTECT, 0, 1));
    put(software(4, OP_READ));
    put(software(4, OP_DELETE));
    drain();
  endtask

  // fills the four candidate sets of flows that share them, then one more insert is refused
  task automatic directed_full();
    int sets  [SUBTABLES] = '{SET_POOL[3], SET_POOL[3], SET_POOL[3], SET_POOL[3]};
    int total;
    total = SUBTABLES * WAYS;
    for (int n = 0; n <= total + 1; n++) same_sets(n, sets);
    for (int n = 0; n < total; n++) begin
      if (n % 3 == 2) put(header(n, ROW_OUT_OTHER, MODE_LEARN));
      else put(header(n, ROW_IN_ACK, MODE_PROTECT));
    end
    put(header(total, ROW_IN_ACK, MODE_PROTECT));
    put(header(total + 1, ROW_IN_ACK, MODE_PROTECT));
    put(header(total + 1, ROW_OUT_OTHER, MODE_LEARN));
    put(software(total, OP_INSERT));
    tick(1);
    put(header(total, ROW_IN_ACK, MODE_PROTECT));
    put(header(total + 1, ROW_IN_ACK, MODE_PROTECT));
    drain();

    // one entry expires, and the next insert replaces it
    put(header(5, ROW_IN_RST, MODE_PROTECT));
    tick(int'(timeouts[2]) + 1);
    put(header(total, ROW_IN_ACK, MODE_PROTECT));
    put(header(total + 1, ROW_IN_ACK, MODE_PROTECT));
    drain();

    for (int n = 0; n <= total + 1; n++) put(software(n, OP_DELETE));
    drain();
  endtask

  // the flow's own expired way is reused although free ways are there
  task automatic directed_own_expired();
    int sets[SUBTABLES] = '{SET_POOL[2], SET_POOL[2], SET_POOL[2], SET_POOL[2]};
    for (int n = 0; n < 6; n++) same_sets(n, sets);
    for (int n = 0; n < 6; n++) put(header(n, ROW_IN_ACK, MODE_PROTECT));
    put(software(1, OP_DELETE));
    put(software(4, OP_DELETE));
    drain();
    tick(int'(timeouts[0]) + 1);
    put(header(5, ROW_IN_ACK, MODE_PROTECT));
    put(header(5, ROW_OUT_SYNACK, MODE_PROTECT));
    put(header(2, ROW_OUT_OTHER, MODE_LEARN));
    put(software(3, OP_INSERT));
    put(software(0, OP_READ));
    drain();
    scan_pass(0);
    for (int n = 0; n < 6; n++) put(software(n, OP_DELETE));
    drain();
  endtask

  // expiry in each phase, a scan pass, then a clear pass
  task automatic directed_scan();
    for (int n = 0; n < 12; n++) begin
      case (n % 4)
        0: put(header(n, ROW_IN_ACK, MODE_PROTECT));
        1: put(header(n, ROW_OUT_OTHER, MODE_LEARN));
        2: put(software(n, OP_INSERT, 0));
        default: begin
          put(software(n, OP_INSERT, 1));
          put(header(n, ROW_IN_RST, MODE_PROTECT));
        end
      endcase
    end
    drain();
    scan_pass(0);
    tick(int'(timeouts[2]) + 1);
    scan_pass(0);
    tick(int'(timeouts[0]) + 1);
    scan_pass(0);
    for (int n = 0; n < 12; n++) put(header(n, ROW_OUT_OTHER, MODE_LEARN));
    drain();
    scan_pass(1);
    for (int n = 0; n < 12; n++) put(software(n, OP_READ));
    drain();
  endtask

  // software insert, rewrite, read and delete of proxied and learned flows
  task automatic directed_software();
    put(software(6, OP_READ));
    put(software(6, OP_DELETE));
    put(software(6, OP_INSERT, 0));
    put(software(6, OP_READ));
    put(software(6, OP_INSERT, 1));
    put(software(6, OP_READ));
    put(header(6, ROW_OUT_OTHER, MODE_PROTECT, 1));
    put(software(6, OP_READ));
    put(software(6, OP_INSERT, 0));
    put(header(6, ROW_IN_ACK, MODE_PROTECT));
    put(software(6, OP_DELETE));
    put(software(6, OP_DELETE));
    put(software(6, OP_READ));
    drain();
  endtask

  function automatic phase_t random_phase();
    phase_t p;
    p.density = (draw(3) == 0) ? 100 : 20 + draw(81);
    p.pool = 2 + draw(POOL_MAX - 1);
    p.protect_pct = draw(101);
    p.learn_pct = draw(101);
    p.valid_pct = 30 + draw(71);
    p.fin_pct = draw(30);
    p.sw_pct = draw(8);
    p.scan_pct = draw(8);
    p.unprotected_pct = draw(15);
    p.ms_step_pct = (draw(4) == 0) ? 0 : 1 + draw(20);
    p.grace_pct = draw(3) == 0 ? 100 : 0;
    return p;
  endfunction

  function automatic flow_item_t random_item();
    int f;
    int pick;
    row_e row;
    mode_e mode;
    f = draw(phase.pool);
    pick = draw(100);
    if (pick < phase.unprotected_pct) return unprotected(chance(30));
    pick = draw(100);
    if (pick < phase.scan_pct) return scan_op(draw(SCAN_OPS), chance(10));
    if (pick < phase.scan_pct + phase.sw_pct) begin
      return software(f, sw_op_e'(1 + draw(3)), chance(50));
    end
    if (chance(3)) flows[f].cookie = 32'(draw64());
    row = row_e'(draw(7));
    if (chance(phase.protect_pct)) mode = MODE_PROTECT;
    else if (chance(phase.learn_pct)) mode = MODE_LEARN;
    else mode = MODE_BYPASS;
    return header(f, row, mode, chance(phase.fin_pct), chance(phase.valid_pct), chance(80));
  endfunction

  task automatic random_run();
    flow_item_t none;
    none = base_item(ITEM_HDR);
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if (c % PHASE_CYCLES == 0) begin
        phase = random_phase();
        grace = chance(phase.grace_pct);
        pool_flows(1 + draw(4));
        if (chance(30)) timeouts = '{31'(3 + draw(60)), 31'(3 + draw(90)), 31'(3 + draw(60))};
        if (chance(10)) begin
          scan_pass(1);
          now_ms = 32'hffff_ffff - 32'(draw(300));
        end
        if (chance(15)) scan_pass(chance(30));
      end
      if (c % (RANDOM_CYCLES / RESETS) == RANDOM_CYCLES / (2 * RESETS)) restart(1 + draw(3));
      if (chance(phase.ms_step_pct)) tick(1 + (chance(10) ? draw(40) : 0));
      if (chance(2)) slot++;
      if (chance(phase.density)) put(random_item());
      else step(0, none);
    end
    drain();
  endtask

  function automatic void check_coverage();
    string missing;
    flow_case_e name;
    for (int d = 1; d <= DISTANCES; d++) begin
      report(distance_hits[d] >= DISTANCE_MIN_HITS, $sformatf(
             "distance %0d reached %0d times", d, distance_hits[d]));
    end
    missing = "";
    for (int k = 0; k < CASE_COUNT; k++) begin
      name = flow_case_e'(k);
      if (case_hits[k] == 0) missing = {missing, " ", name.name()};
    end
    report(missing == "", {"cases never reached:", missing});
    missing = "";
    for (int r = 0; r < 7; r++) begin
      for (int c = 0; c < 5; c++) begin
        if (cell_hits[r][c] == 0) missing = {missing, $sformatf(" row %0d column %0d", r, c)};
      end
    end
    report(missing == "", {"cells never reached:", missing});
  endfunction

  initial begin
    rst_n = 1'b0;
    valid = 1'b0;
    ctx = '0;
    lookup = 1'b0;
    flow_hash = '0;
    info = '0;
    mac = '0;
    handshake_ms = '0;
    idle_ms = '0;
    close_ms = '0;
    void'($value$plusargs("seed=%d", seed_value));
    seed(seed_value);
    for (int k = 0; k <= OUT_DELAY; k++) pipe[k].valid = 0;
    pool_flows(4);
    phase = random_phase();

    restart(4);
    directed_distance();
    directed_chain();
    directed_software();
    directed_own_expired();
    directed_full();
    directed_scan();
    random_run();

    check_coverage();
    report(model.undefined_reads == 0, $sformatf(
           "%0d reads of sets before their init op", model.undefined_reads));
    $display("%0d items", items);
    for (int d = 1; d <= DISTANCES; d++) $display("distance %0d: %0d items", d, distance_hits[d]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "flow table mismatches");
    $finish;
  end

endmodule
