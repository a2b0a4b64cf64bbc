module tb_vol_cms;
  import shm_vol_pkg::*;
  import tb_vol_cms_pkg::*;

  localparam int STAGES = 16;
  localparam int DISTANCES = 7;
  localparam int RAM_DISTANCE = 6;
  localparam int DRAIN_CYCLES = 12;
  localparam int PHASE_CYCLES = 2000;
  localparam int REPORT_LIMIT = 20;
  localparam int RESETS = 5;
`ifdef SHM_VOL_SIZE_FORMAL
  localparam int RANDOM_CYCLES = 200_000;
  localparam int INDEX_POOL[8] = '{0, 1, 2, 3, 0, 1, 2, 3};
  localparam longint THRESHOLDS[8] = '{0, 1, 2, 5, 40, 1000, 65535, 65536};
  localparam int FAST_WINDOWS = 150;
`else
  localparam int RANDOM_CYCLES = 100_000;
  localparam int INDEX_POOL[8] = '{0, 1, 2, 63, 64, 2048, CMS_DEPTH - 2, CMS_DEPTH - 1};
  localparam longint THRESHOLDS[8] = '{0, 1, 2, 5, 40, 1000, 100_000, 64'hffff_ffff};
  localparam int FAST_WINDOWS = 40;
`endif
  localparam int SATURATE_HEADERS = int'((COUNT_LIMIT + 64'hfffe) / 64'hffff) + 2;
  localparam int WATCHDOG_CYCLES = RANDOM_CYCLES + SATURATE_HEADERS + 40 * CMS_DEPTH + 60_000;
  localparam int INDEX_SAME = 0;
  localparam int INDEX_ROWS = 1;
  localparam int INDEX_SWEEP = 2;
  localparam int INDEX_ANY = 3;

  typedef logic [CMS_ROWS-1:0][CMS_IDX_W-1:0] indexes_t;

  typedef struct {
    bit         bubble;
    bit         window_end;
    item_kind_e kind;
    bit         cms_op;
    indexes_t   index;
    int         incr;
    bit         listed;
    bit         read_listed;
    longint     threshold;
  } spec_t;

  typedef struct {
    item_t                     item;
    logic                      listed;
    logic [THRESHOLD_BITS-1:0] threshold;
    int                        tag;
    cms_expect_t               expect_s9;
  } stage_t;

  typedef struct {
    logic               crossed;
    logic [COUNT_W-1:0] estimate;
    logic               wrote;
    logic               sw_done;
    cms_resp_t          sw_resp;
  } seen_t;

  typedef struct {
    int bubble_pct;
    int window_permille;
    int scan_pct;
    int sw_pct;
    int index_mode;
    int pool_span;
    int bytes_pct;
    int listed_pct;
  } phase_t;

  logic                           clk;
  logic                           rst_n = 1'b0;
  int                             cycle = 0;

  item_t                          s4;
  item_t                          s5;
  item_t                          s6;
  item_t                          s7;
  item_t                          s8;
  logic      [THRESHOLD_BITS-1:0] s7_threshold;
  logic                           s8_listed;
  sw_cmd_t                        sw_cmd;
  logic                           s8_cross;
  logic      [       COUNT_W-1:0] s9_estimate;
  logic                           s9_sw_done;
  cms_resp_t                      s9_sw_resp;
  logic                           s9_write;

  logic      [      CMS_ROWS-1:0] ram_rd_en;
  indexes_t                       ram_rd_addr;
  logic      [      CMS_ROWS-1:0] ram_rd_access;
  cms_cell_t [      CMS_ROWS-1:0] ram_rd_data;
  logic      [      CMS_ROWS-1:0] ram_wr_en;
  indexes_t                       ram_wr_addr;
  cms_cell_t [      CMS_ROWS-1:0] ram_wr_data;

  shm_vol_cms dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_s4          (s4),
      .i_s5          (s5),
      .i_s6          (s6),
      .i_s7          (s7),
      .i_s8          (s8),
      .i_s7_threshold(s7_threshold),
      .i_s8_listed   (s8_listed),
      .i_sw_cmd      (sw_cmd),
      .o_s8_cross    (s8_cross),
      .o_s9_estimate (s9_estimate),
      .o_s9_sw_done  (s9_sw_done),
      .o_s9_sw_resp  (s9_sw_resp),
      .o_s9_write    (s9_write)
  );

  // table ports of every row
  for (genvar r = 0; r < CMS_ROWS; r++) begin : g_probe
    assign ram_rd_en[r] = dut.g_row[r].u_ram.i_rd_en;
    assign ram_rd_addr[r] = dut.g_row[r].u_ram.i_rd_addr;
    assign ram_rd_access[r] = dut.g_row[r].u_ram.i_rd_access;
    assign ram_rd_data[r] = dut.g_row[r].u_ram.o_rd_data;
    assign ram_wr_en[r] = dut.g_row[r].u_ram.i_wr_en;
    assign ram_wr_addr[r] = dut.g_row[r].u_ram.i_wr_addr;
    assign ram_wr_data[r] = dut.g_row[r].u_ram.i_wr_data;
  end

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

  cms_model model = new();
  stage_t pipe[STAGES];
  seen_t seen[int];
  int next_tag = 0;
  int case_hits[CASE_COUNT];
  int youngest_hits[DISTANCES+1];
  int header_hits[DISTANCES+1];
  int maint_hits[DISTANCES+1];
  int several_hits = 0;
  int ram_seen[DISTANCES+1];
  int ram_missed[DISTANCES+1];
  int passed = 0;
  int failed = 0;
  longint unsigned rng = 64'h564f_4c43_4d53_0001;

  // state sampled at s0, with the pass ages kept by the scanner rules
  logic [STAMP_BITS-1:0] epoch = '0;
  int sweep_pos = 0;
  int cur_age = 0;
  int prev_age = 0;
  logic [SEQ_W-1:0] seq = '0;
  int sw_free_cycle = 0;
  bit hold_ages = 0;
  phase_t phase;
  longint threshold = 100;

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

  function automatic logic [63:0] draw64();
    return {32'(draw(32'hffff_ffff)), 32'(draw(32'hffff_ffff))};
  endfunction

  function automatic indexes_t same_index(int index);
    indexes_t result;
    for (int r = 0; r < CMS_ROWS; r++) begin
      result[r] = CMS_IDX_W'(index);
    end
    return result;
  endfunction

  function automatic indexes_t random_indexes();
    indexes_t result;
    int offset;
    case (phase.index_mode)
      INDEX_SAME: result = same_index(INDEX_POOL[draw(phase.pool_span)]);
      INDEX_ROWS: begin
        for (int r = 0; r < CMS_ROWS; r++) begin
          result[r] = CMS_IDX_W'(INDEX_POOL[draw(phase.pool_span)]);
        end
      end
      INDEX_SWEEP: begin
        for (int r = 0; r < CMS_ROWS; r++) begin
          offset = int'(draw(3)) - 1;
          result[r] = CMS_IDX_W'(sweep_pos + offset);
        end
      end
      default: begin
        for (int r = 0; r < CMS_ROWS; r++) begin
          result[r] = CMS_IDX_W'(draw(CMS_DEPTH));
        end
      end
    endcase
    return result;
  endfunction

  function automatic int random_incr();
    if (!chance(phase.bytes_pct)) return 1;
    case (draw(
        6
    ))
      0: return 0;
      1: return 64;
      2: return 1500;
      3: return 65535;
      default: return int'(draw(65536));
    endcase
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
    cms_expect_t e;
    bit ok;
    bit lookup;
    int tag;

    e   = pipe[9].expect_s9;
    tag = pipe[9].tag;

    // table writes of every row
    for (int r = 0; r < CMS_ROWS; r++) begin
      ok = (ram_wr_en[r] == e.write[r]) &&
          (!e.write[r] || ((ram_wr_addr[r] == e.index[r]) && (ram_wr_data[r] == e.data[r])));
      if (pipe[9].item.valid || ram_wr_en[r]) begin
        report(ok, $sformatf(
               "tag %0d kind %0d row %0d write %0d index %0d data %0d/%0d, expected %0d %0d %0d/%0d",
               tag,
               pipe[9].item.ctx.kind,
               r,
               ram_wr_en[r],
               ram_wr_addr[r],
               ram_wr_data[r].stamp,
               ram_wr_data[r].count,
               e.write[r],
               e.index[r],
               e.data[r].stamp,
               e.data[r].count
               ));
      end
    end
    report(s9_write == (|e.write), $sformatf("tag %0d o_s9_write %0d", tag, s9_write));

    // estimate and software result
    if (e.estimate_valid) begin
      report(s9_estimate == e.estimate, $sformatf(
             "tag %0d estimate %0d, expected %0d", tag, s9_estimate, e.estimate));
    end
    ok = (s9_sw_done == e.sw_done) && (!e.sw_done || (s9_sw_resp == e.sw_resp));
    if (e.sw_done || s9_sw_done) begin
      report(ok, $sformatf(
             "tag %0d sw done %0d resp %p, expected %0d %p",
             tag,
             s9_sw_done,
             s9_sw_resp,
             e.sw_done,
             e.sw_resp
             ));
    end
    if (pipe[9].item.valid && seen.exists(tag)) begin
      seen_t s = seen[tag];
      s.estimate = s9_estimate;
      s.wrote = s9_write;
      s.sw_done = s9_sw_done;
      s.sw_resp = s9_sw_resp;
      seen[tag] = s;
    end

    // live-copy lookup at s4 and macro access at s6
    lookup = pipe[4].item.valid && (pipe[4].item.ctx.kind != ITEM_INIT) &&
        ((pipe[4].item.ctx.kind != ITEM_SW) || pipe[4].item.cms_read);
    for (int r = 0; r < CMS_ROWS; r++) begin
      ok = (ram_rd_en[r] == lookup) && (!lookup || (ram_rd_addr[r] == pipe[4].item.hash.row_index[r]));
      if (lookup || ram_rd_en[r]) begin
        report(ok, $sformatf(
               "tag %0d row %0d lookup %0d index %0d, expected %0d %0d",
               pipe[4].tag,
               r,
               ram_rd_en[r],
               ram_rd_addr[r],
               lookup,
               pipe[4].item.hash.row_index[r]
               ));
      end
      ok = ram_rd_access[r] == (pipe[6].item.valid && pipe[6].item.cms_read);
      if (pipe[6].item.valid || ram_rd_access[r]) begin
        report(ok, $sformatf("tag %0d row %0d access %0d", pipe[6].tag, r, ram_rd_access[r]));
      end
    end
  endfunction

  // the youngest older write to each row's index, by distance
  function automatic void cover_distances();
    int youngest;
    int writers;
    if (!pipe[8].item.valid || !pipe[8].item.cms_read) return;
    for (int r = 0; r < CMS_ROWS; r++) begin
      youngest = 0;
      writers  = 0;
      for (int d = 1; d <= DISTANCES; d++) begin
        if (pipe[8+d].item.valid && pipe[8+d].expect_s9.write[r] &&
            (pipe[8+d].expect_s9.index[r] == pipe[8].item.hash.row_index[r])) begin
          writers++;
          if (youngest == 0) youngest = d;
        end
      end
      if (writers > 1) several_hits++;
      if (youngest != 0) begin
        youngest_hits[youngest]++;
        if (pipe[8+youngest].item.ctx.kind == ITEM_HDR) header_hits[youngest]++;
        else maint_hits[youngest]++;
      end
    end
  endfunction

  // whether the table read of the item at s7 returned its youngest older write, when that write
  // is two or more ahead
  function automatic void cover_ram();
    int found;
    if (!pipe[7].item.valid || !pipe[7].item.cms_read) return;
    for (int r = 0; r < CMS_ROWS; r++) begin
      found = 0;
      for (int d = 1; (d <= DISTANCES) && (found == 0); d++) begin
        if (pipe[7+d].item.valid && pipe[7+d].expect_s9.write[r] &&
            (pipe[7+d].expect_s9.index[r] == pipe[7].item.hash.row_index[r])) begin
          found = d;
          if (d > 1) begin
            if (ram_rd_data[r] == pipe[7+d].expect_s9.data[r]) ram_seen[d]++;
            else ram_missed[d]++;
          end
        end
      end
    end
  endfunction

  function automatic void check_s8();
    cms_expect_t e;
    seen_t s;

    e = model.step(pipe[8].item, pipe[8].listed, pipe[8].threshold);
    pipe[8].expect_s9 = e;
    foreach (e.cases[i]) case_hits[e.cases[i]]++;
    cover_distances();
    if (pipe[8].item.valid) begin
      report(s8_cross == e.crossed, $sformatf(
             "tag %0d kind %0d index %p incr %0d threshold %0d cross %0d, expected %0d",
             pipe[8].tag,
             pipe[8].item.ctx.kind,
             pipe[8].item.hash.row_index,
             pipe[8].item.incr,
             pipe[8].threshold,
             s8_cross,
             e.crossed
             ));
      s.crossed = s8_cross;
      s.estimate = '0;
      s.wrote = 0;
      s.sw_done = 0;
      s.sw_resp = '0;
      seen[pipe[8].tag] = s;
    end else begin
      report(!s8_cross, "cross without an item at s8");
    end
  endfunction

  function automatic void check_coverage();
    for (int c = 1; c < CASE_COUNT; c++) begin
      $display("case %-22s %0d", cms_case_e'(c), case_hits[c]);
      report(case_hits[c] > 0, $sformatf("case %s never taken", cms_case_e'(c)));
    end
    $display("rows with several older writes to their index: %0d", several_hits);
    report(several_hits > 0, "no row with several older writes");
    for (int d = 2; d <= DISTANCES; d++) begin
      $display("table read with the youngest older write at distance %0d: seen %0d, missed %0d", d,
               ram_seen[d], ram_missed[d]);
      if (d >= RAM_DISTANCE) begin
        report(ram_missed[d] == 0, $sformatf("table read missed a write at distance %0d", d));
      end
`ifndef SHM_VOL_SIZE_FORMAL
      if ((d == RAM_DISTANCE - 1) || (d == RAM_DISTANCE - 2)) begin
        report(ram_missed[d] > 0, $sformatf("table read never missed a write at distance %0d", d));
      end
`endif
    end
    for (int d = 1; d <= DISTANCES; d++) begin
      $display("youngest older write at distance %0d: %0d (header %0d, maintenance %0d)", d,
               youngest_hits[d], header_hits[d], maint_hits[d]);
      if (d <= RAM_DISTANCE) begin
        report(header_hits[d] > 0, $sformatf("no header write at distance %0d", d));
        report(maint_hits[d] > 0, $sformatf("no maintenance write at distance %0d", d));
      end
    end
  endfunction

  // stimulus
  function automatic spec_t bubble();
    spec_t sp;
    sp.bubble = 1;
    sp.window_end = 0;
    sp.kind = ITEM_HDR;
    sp.cms_op = 0;
    sp.index = '0;
    sp.incr = 0;
    sp.listed = 0;
    sp.read_listed = 0;
    sp.threshold = 0;
    return sp;
  endfunction

  function automatic spec_t header(indexes_t index, int incr, longint limit);
    spec_t sp = bubble();
    sp.bubble = 0;
    sp.index = index;
    sp.incr = incr;
    sp.threshold = limit;
    return sp;
  endfunction

  function automatic spec_t sketch_read(indexes_t index);
    spec_t sp = bubble();
    sp.bubble = 0;
    sp.kind   = ITEM_SW;
    sp.cms_op = 1;
    sp.index  = index;
    sp.listed = 1'(draw(2));
    return sp;
  endfunction

  function automatic spec_t scan();
    spec_t sp = bubble();
    sp.bubble = 0;
    sp.kind   = ITEM_SCAN;
    sp.listed = 1'(draw(2));
    return sp;
  endfunction

  function automatic stage_t make_stage(spec_t sp);
    stage_t st;
    st.item = '0;
    st.listed = 1'b0;
    st.threshold = '0;
    st.tag = next_tag;
    st.expect_s9 = model.step('0, 0, '0);
    next_tag++;

    if (sp.window_end) begin
      epoch++;
      if ((cur_age < PASS_AGE_MAX) && !hold_ages) cur_age++;
      if ((prev_age < PASS_AGE_MAX) && !hold_ages) prev_age++;
    end
    if (sp.bubble) return st;

    // fields the unit does not use are random
    st.item.valid = 1'b1;
    st.item.ctx.kind = sp.kind;
    st.item.ctx.ms = 32'(draw(32'hffff_ffff));
    st.item.ctx.now = draw64();
    st.item.ctx.epoch = epoch;
    st.item.ctx.bank = 1'(draw(2));
    st.item.ctx.wsalt_sel = 1'(draw(2));
    st.item.ctx.psalt_gen = PSALT_GEN_W'(draw(16));
    st.item.ctx.sweep_pos = CMS_IDX_W'(sweep_pos);
    st.item.ctx.cur_pass_old = cur_age >= STAMP_AGE_LIMIT;
    st.item.ctx.prev_pass_old = prev_age >= STAMP_AGE_LIMIT;
    st.item.ctx.scan_pol = 1'(draw(2));
    st.item.ctx.maint_index = CMS_IDX_W'(draw(CMS_DEPTH));
    st.item.ctx.maint_set = POL_SET_W'(draw(POL_SETS));
    st.item.ctx.seq = seq;
    st.item.key = {8'(draw(256)), draw64()};
    st.item.len = LEN_W'(draw(65536));
    st.item.incr = INCR_W'(sp.incr);
    st.item.hash.row_index = sp.index;
    st.item.hash.pol_set = POL_SET_W'(draw(POL_SETS));
    st.listed = sp.listed;
    st.threshold = THRESHOLD_BITS'(sp.threshold);

    case (sp.kind)
      ITEM_HDR: begin
        st.item.cms_read = !sp.listed || sp.read_listed;
        seq++;
      end
      ITEM_SW: begin
        st.item.cms_read = sp.cms_op;
        sw_free_cycle = cycle + STAGES + 1;
      end
      ITEM_SCAN: begin
        st.item.ctx.maint_index = CMS_IDX_W'(sweep_pos);
        st.item.hash.row_index = same_index(sweep_pos);
        st.item.cms_read = 1'b1;
        if (sweep_pos == CMS_DEPTH - 1) begin
          sweep_pos = 0;
          prev_age  = cur_age;
          cur_age   = 0;
        end else begin
          sweep_pos++;
        end
      end
      default: begin
        st.item.ctx.maint_index = sp.index[0];
        st.item.hash.row_index = same_index(int'(sp.index[0]));
        st.item.cms_read = 1'b0;
      end
    endcase
    return st;
  endfunction

  function automatic spec_t random_spec();
    spec_t sp;
    int pick;

    if (chance(phase.bubble_pct)) begin
      sp = bubble();
    end else begin
      pick = int'(draw(100));
      if (pick < phase.scan_pct) begin
        sp = scan();
      end else if ((pick < phase.scan_pct + phase.sw_pct) && (cycle >= sw_free_cycle)) begin
        sp = sketch_read(random_indexes());
        sp.cms_op = draw(4) != 0;
        sp.incr = random_incr();
        sp.threshold = THRESHOLDS[draw(8)];
      end else begin
        sp = header(random_indexes(), random_incr(), threshold);
        sp.listed = chance(phase.listed_pct);
        sp.read_listed = 1'(draw(2));
      end
    end
    sp.window_end = draw(1000) < phase.window_permille;
    return sp;
  endfunction

  function automatic phase_t random_phase(bit starve);
    phase_t ph;
    ph.bubble_pct = (draw(3) == 0) ? 0 : int'(draw(40));
    ph.window_permille = (draw(3) == 0) ? FAST_WINDOWS : int'(draw(4));
    ph.scan_pct = (draw(3) == 0) ? 40 : int'(draw(12));
    ph.sw_pct = int'(draw(10));
    ph.index_mode = int'(draw(4));
    ph.pool_span = 1 + int'(draw(8));
    ph.bytes_pct = (draw(2) == 0) ? 0 : int'(draw(101));
    ph.listed_pct = int'(draw(30));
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

    // cms_read is decided only at s5, so the unit gets a random value at s4
    s4 = pipe[4].item;
    s4.cms_read = 1'(draw(2));

    // the op of a software item at s4 follows its cms_read
    sw_cmd = $bits(sw_cmd_t)'({draw64(), draw64()});
    sw_cmd.op = sw_op_e'(draw(5));
    if (pipe[4].item.valid && (pipe[4].item.ctx.kind == ITEM_SW)) begin
      sw_cmd.op = pipe[4].item.cms_read ? OP_CMS_READ : sw_op_e'(draw(4));
    end
    s5 = pipe[5].item;
    s6 = pipe[6].item;
    s7 = pipe[7].item;
    s8 = pipe[8].item;
    s7_threshold = pipe[7].threshold;
    s8_listed = pipe[8].listed;
    #0.5;
    check_s9();
    check_s8();
    cover_ram();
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
    for (int i = 0; i < CMS_DEPTH; i++) begin
      spec_t sp = bubble();
      sp.bubble = 0;
      sp.kind   = ITEM_INIT;
      sp.index  = same_index(i);
      sp.listed = 1'(draw(2));
      step(sp, i != 0);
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

  function automatic void pad(ref spec_t list[$], input int length);
    for (int i = 0; i < length; i++) list.push_back(bubble());
  endfunction

  // directed expectations
  function automatic void expect_header(int tag, bit crossed, longint estimate, bit wrote,
                                        string name);
    bit ok = seen.exists(
        tag
    ) && (seen[tag].crossed == crossed) && (seen[tag].estimate == COUNT_W'(estimate)) &&
        (seen[tag].wrote == wrote);
    report(
        ok, $sformatf(
        "%s: tag %0d expected cross %0d estimate %0d write %0d", name, tag, crossed, estimate, wrote
        ));
  endfunction

  function automatic void expect_read(int tag, longint counts[CMS_ROWS], string name);
    longint low = counts[0];
    bit ok = seen.exists(tag) && seen[tag].sw_done;
    for (int r = 0; r < CMS_ROWS; r++) begin
      if (counts[r] < low) low = counts[r];
      ok = ok && (seen[tag].sw_resp.count[r] == COUNT_W'(counts[r]));
    end
    ok = ok && (seen[tag].sw_resp.estimate == COUNT_W'(low));
    report(ok, $sformatf("%s: read tag %0d expected %p", name, tag, counts));
  endfunction

  function automatic indexes_t spread(int base);
    indexes_t result;
    for (int r = 0; r < CMS_ROWS; r++) begin
      result[r] = CMS_IDX_W'(base + 3 * r);
    end
    return result;
  endfunction

  // one key at a fixed distance, with a different key sharing one row. the gaps are bubbles, or
  // listed headers of the same key that look up the table without reading it, which steers the
  // writes between the two copies
  function automatic void gap(ref spec_t list[$], input int length, input indexes_t index,
                              input bit lookups);
    for (int i = 0; i < length; i++) begin
      if (lookups) begin
        list.push_back(header(index, 1, 3));
        list[$].listed = 1;
      end else begin
        list.push_back(bubble());
      end
    end
  endfunction

  task automatic directed_distance(int distance, bit lookups);
    spec_t list[$];
    int tags[$];
    int at[6];
    indexes_t key;
    indexes_t other;
    string name;
    longint expect_key[CMS_ROWS];
    longint expect_other[CMS_ROWS];

    name = $sformatf("distance %0d%s", distance, lookups ? " with lookups" : "");
    key = spread(0);
    other = spread(1);
    other[2] = key[2];
    for (int i = 0; i < 5; i++) begin
      if (i != 0) gap(list, distance - 1, key, lookups);
      at[i] = list.size();
      list.push_back(header(key, 1, 3));
    end
    list[0].window_end = 1;
    gap(list, distance - 1, key, lookups);
    at[5] = list.size();
    list.push_back(header(other, 2, 8));
    pad(list, STAGES);
    list.push_back(sketch_read(key));
    list.push_back(sketch_read(other));
    run_list(list, tags);
    for (int i = 0; i < 5; i++) expect_header(tags[at[i]], i >= 2, longint'(i) + 1, 1, name);
    expect_header(tags[at[5]], 0, 2, 1, name);
    for (int r = 0; r < CMS_ROWS; r++) begin
      expect_key[r]   = (r == 2) ? 7 : 5;
      expect_other[r] = (r == 2) ? 7 : 2;
    end
    expect_read(tags[$-1], expect_key, name);
    expect_read(tags[$], expect_other, name);
  endtask

  // one key every cycle across a window end, in byte mode, with a listed header in between
  task automatic directed_rollover();
    spec_t list[$];
    int tags[$];
    longint expect_key[CMS_ROWS];

    for (int i = 0; i < 8; i++) begin
      list.push_back(header(spread(4), 1000, 3000));
      if (i == 2) list[i].window_end = 1;
    end
    list[0].window_end = 1;
    list[5].listed = 1;
    list[5].read_listed = 1;
    list[6].listed = 1;
    list.push_back(sketch_read(spread(4)));
    run_list(list, tags);
    expect_header(tags[0], 0, 1000, 1, "rollover");
    expect_header(tags[1], 0, 2000, 1, "rollover");
    expect_header(tags[2], 0, 1000, 1, "rollover");
    expect_header(tags[3], 0, 2000, 1, "rollover");
    expect_header(tags[4], 1, 3000, 1, "rollover");
    expect_header(tags[5], 1, 4000, 0, "rollover listed");
    report(seen.exists(tags[6]) && !seen[tags[6]].crossed && !seen[tags[6]].wrote,
           "rollover: a listed header without a read writes nothing");
    expect_header(tags[7], 1, 4000, 1, "rollover");
    for (int r = 0; r < CMS_ROWS; r++) expect_key[r] = 4000;
    expect_read(tags[8], expect_key, "rollover");
  endtask

  // counts stop at the largest value, and a threshold of that value is reached there
  function automatic longint saturated(int headers);
    longint unsigned total = longint'(headers) * 64'hffff;
    return (total > COUNT_LIMIT) ? longint'(COUNT_LIMIT) : longint'(total);
  endfunction

  task automatic directed_saturate();
    spec_t list[$];
    int tags[$];
    longint count;
    longint expect_key[CMS_ROWS];

    for (int i = 0; i < SATURATE_HEADERS; i++) begin
      list.push_back(header(spread(7), 65535, longint'(COUNT_LIMIT)));
    end
    list[0].window_end = 1;
    list.push_back(sketch_read(spread(7)));
    run_list(list, tags);
    for (int i = SATURATE_HEADERS - 3; i < SATURATE_HEADERS; i++) begin
      count = saturated(i + 1);
      expect_header(tags[i], count == longint'(COUNT_LIMIT), count, 1, "saturate");
    end
    for (int r = 0; r < CMS_ROWS; r++) expect_key[r] = longint'(COUNT_LIMIT);
    expect_read(tags[SATURATE_HEADERS], expect_key, "saturate");
  endtask

  // a scanned cell is retired at age 64, an unscanned one aliases after 128 windows unless its
  // pass ages make it overdue
  task automatic directed_retire(bit ages_run);
    spec_t list[$];
    int tags[$];
    int at;
    string name;
    longint expect_scanned[CMS_ROWS];
    longint expect_other[CMS_ROWS];

    name = ages_run ? "retire, overdue" : "retire, ages held";
    restart();
    hold_ages = !ages_run;
    for (int i = 0; i < 5; i++) list.push_back(header(same_index(0), 1, 1000));
    for (int i = 0; i < 5; i++) list.push_back(header(same_index(1), 1, 1000));
    for (int i = 0; i < STAMP_AGE_LIMIT; i++) begin
      list.push_back(bubble());
      list[$].window_end = 1;
    end
    at = list.size();
    list.push_back(scan());
    for (int i = 0; i < STAMP_AGE_LIMIT; i++) begin
      list.push_back(bubble());
      list[$].window_end = 1;
    end
    list.push_back(sketch_read(same_index(0)));
    list.push_back(sketch_read(same_index(1)));
    run_list(list, tags);
    hold_ages = 0;
    report(seen.exists(tags[at]) && seen[tags[at]].wrote, {name, ": scan retires an old cell"});
    for (int r = 0; r < CMS_ROWS; r++) begin
      expect_scanned[r] = 0;
      expect_other[r]   = ages_run ? 0 : 5;
    end
    expect_read(tags[$-1], expect_scanned, name);
    expect_read(tags[$], expect_other, name);
  endtask

  // random items in phases, with resets of one to three cycles in mid-traffic
  task automatic random_run();
    bit starve;
    restart();
    for (int c = 0; c < RANDOM_CYCLES; c++) begin
      if ((c % PHASE_CYCLES) == 0) begin
        starve = draw(5) == 0;
        phase = random_phase(starve);
        threshold = THRESHOLDS[draw(8)];
      end
      if (chance(1)) threshold = THRESHOLDS[draw(8)];
      if (((c % (RANDOM_CYCLES / RESETS)) == 0) && (c != 0)) begin
        restart(1 + int'(draw(3)));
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
    s4 = '0;
    s5 = '0;
    s6 = '0;
    s7 = '0;
    s8 = '0;
    s7_threshold = '0;
    s8_listed = 1'b0;
    sw_cmd = '0;

    restart();
    for (int distance = 1; distance <= DISTANCES; distance++) begin
      directed_distance(distance, 0);
      directed_distance(distance, 1);
    end
    directed_rollover();
    directed_saturate();
    directed_retire(0);
    directed_retire(1);
    random_run();

    check_coverage();
    report(model.undefined_reads == 0, $sformatf(
           "%0d reads of cells before initialization", model.undefined_reads));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "sketch mismatches");
    end
    $finish;
  end

endmodule
