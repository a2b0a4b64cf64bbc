module shm_vol_shadow
  import shm_vol_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    // verdict stream
    input  logic                                                i_hdr_accept,
    input  logic                                                i_verdict_valid,
    input  logic                                                i_verdict_ready,
    // table writes at s9
    input  logic        [          CMS_ROWS-1:0]                i_cms_wr_en,
    input  logic        [          CMS_ROWS-1:0][CMS_IDX_W-1:0] i_cms_wr_index,
    input  cms_cell_t   [          CMS_ROWS-1:0]                i_cms_wr_cell,
    input  logic                                                i_pol_wr_en,
    input  logic        [         POL_SET_W-1:0]                i_pol_wr_set,
    input  pol_row_t                                            i_pol_wr_row,
    // items at s7 and s8
    /* verilator lint_off UNUSEDSIGNAL */  // the rules read some item fields only
    input  item_t                                               i_s7,
    input  item_t                                               i_s8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    THRESHOLD_BITS-1:0]                i_s7_threshold,
    input  logic                                                i_s8_listed,
    input  cms_cell_t   [          CMS_ROWS-1:0]                i_s8_cms_value,
    input  cms_counts_t                                         i_s8_cms_count,
    input  logic        [          CMS_ROWS-1:0]                i_s8_cms_wr_en,
    input  cms_cell_t   [          CMS_ROWS-1:0]                i_s8_cms_wr_cell,
    // scanner premise
    input  logic        [           MS_BITS-1:0]                i_ms,
    input  logic        [SCAN_INTERVAL_BITS-1:0]                i_scan_interval,
    input  logic                                                i_sw_take,
    input  logic                                                i_scan_short,
    input  logic                                                i_warm,
    // configuration
    input  logic                                                i_bank,
    input  logic        [         CFG_BANKS-1:0]                i_bank_inflight,
    input  cfg_bank_t   [         CFG_BANKS-1:0]                i_bank_cfg,
    // sequential state at s8
    output cms_cell_t   [          CMS_ROWS-1:0]                o_cms_cell,
    output pol_row_t                                            o_pol_row,
    output logic                                                o_cms_count_ok,
    output logic                                                o_cms_write_ok,
    output logic                                                o_cms_cross,
    output logic                                                o_s8_live,
    output logic                                                o_s10_live,
    // verdict order
    output logic        [             SEQ_W-1:0]                o_sent_seq,
    output logic        [                   7:0]                o_owed,
    // release bound
    output logic                                                o_release_late,
    output logic                                                o_release_lag,
    // commit
    output logic                                                o_bank_flip_busy,
    output logic                                                o_bank_changed,
    output logic        [           PIPE_LAST:1]                o_stage_bank,
    output action_e     [          PROFILES-1:0]                o_s10_actions
);

  localparam int RUN_W = 12;
  localparam int FREE_WINDOW = 16;
  localparam int RELEASE_MARGIN = 23;
  localparam int WAIT_W = $clog2(POL_SETS * (2 ** SCAN_INTERVAL_BITS) + RELEASE_MARGIN + 1);
  localparam int ACTION_STAGE = 10;
  localparam logic [STAMP_BITS-1:0] AGE_LIMIT = STAMP_BITS'(STAMP_AGE_LIMIT);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // tables as a sequential machine holds them
  cms_cell_t cms_table_r[CMS_ROWS] [CMS_DEPTH];
  pol_row_t  pol_table_r[POL_SETS];

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      if (i_cms_wr_en[r]) begin
        cms_table_r[r][i_cms_wr_index[r]] <= i_cms_wr_cell[r];
      end
    end
    if (i_pol_wr_en) begin
      pol_table_r[i_pol_wr_set] <= i_pol_wr_row;
    end
  end

  // the item one ahead is writing at s9 while this one is at s8
  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      o_cms_cell[r] = (i_cms_wr_en[r] && (i_cms_wr_index[r] == i_s8.hash.row_index[r])) ?
          i_cms_wr_cell[r] : cms_table_r[r][i_s8.hash.row_index[r]];
    end
  end

  assign o_pol_row = (i_pol_wr_en && (i_pol_wr_set == i_s8.hash.pol_set)) ? i_pol_wr_row :
      pol_table_r[i_s8.hash.pol_set];

  // threshold of the s8 item, taken by the sketch at s7
  logic [THRESHOLD_BITS-1:0] s8_threshold_r;

  always_ff @(posedge i_clk) begin
    if (i_s7.valid) begin
      s8_threshold_r <= i_s7_threshold;
    end
  end

  // sketch rule applied to the counters the item sees, which f_cms_cells checks against the
  // sequential ones. the rule checks the count read from each counter on its own and adds the
  // increment to the rtl's count, so that the solver never has to match two adders whose inputs
  // differ in form.
  logic                                    hdr_read;
  logic                                    scan_item;
  logic                                    init_item;
  logic        [CMS_ROWS-1:0]              overdue;
  logic        [CMS_ROWS-1:0]              fresh;
  logic        [CMS_ROWS-1:0]              retire;
  logic        [CMS_ROWS-1:0]              reach;
  cms_counts_t                             count_read;
  logic        [CMS_ROWS-1:0][COUNT_W-1:0] count_new;
  logic        [CMS_ROWS-1:0]              rule_wr_en;
  cms_cell_t   [CMS_ROWS-1:0]              rule_cell;

  assign hdr_read  = i_s8.valid && (i_s8.ctx.kind == ITEM_HDR) && i_s8.cms_read;
  assign scan_item = i_s8.valid && (i_s8.ctx.kind == ITEM_SCAN);
  assign init_item = i_s8.valid && (i_s8.ctx.kind == ITEM_INIT);

  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      logic [COUNT_W:0] sum;
      logic [STAMP_BITS-1:0] age;
      overdue[r] = (i_s8.hash.row_index[r] < i_s8.ctx.sweep_pos) ? i_s8.ctx.cur_pass_old :
          i_s8.ctx.prev_pass_old;
      fresh[r] = !overdue[r] && (i_s8_cms_value[r].stamp == i_s8.ctx.epoch);
      count_read[r] = fresh[r] ? i_s8_cms_value[r].count : '0;
      sum = {1'b0, i_s8_cms_count[r]} + (COUNT_W + 1)'(i_s8.incr);
      count_new[r] = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
      age = i_s8.ctx.epoch - i_s8_cms_value[r].stamp;
      retire[r] = (overdue[r] || (age >= AGE_LIMIT)) && (i_s8_cms_value[r].count != '0);
      reach[r] = THRESHOLD_BITS'(count_new[r]) >= s8_threshold_r;

      rule_cell[r].stamp = i_s8.ctx.epoch;
      rule_cell[r].count = '0;
      rule_wr_en[r] = 1'b0;
      if (init_item) begin
        rule_cell[r].stamp = '0;
        rule_wr_en[r] = 1'b1;
      end else if (scan_item) begin
        rule_wr_en[r] = retire[r];
      end else if (hdr_read) begin
        rule_cell[r].count = count_new[r];
        rule_wr_en[r] = !i_s8_listed;
      end
    end
  end

  assign o_cms_cross = hdr_read && (&reach);

  assign o_cms_count_ok = !(i_s8.valid && i_s8.cms_read) || (i_s8_cms_count == count_read);

  always_comb begin
    o_cms_write_ok = i_s8_cms_wr_en == rule_wr_en;
    for (int r = 0; r < CMS_ROWS; r++) begin
      o_cms_write_ok &= !rule_wr_en[r] || (i_s8_cms_wr_cell[r] == rule_cell[r]);
    end
  end

  // live entry of the header key
  logic s9_live_r;
  logic s10_live_r;

  always_comb begin
    o_s8_live = 1'b0;
    for (int w = 0; w < POL_WAYS; w++) begin
      o_s8_live |= entry_live(o_pol_row.way[w], i_s8.ctx.ms) && (o_pol_row.way[w].key == i_s8.key);
    end
    o_s8_live &= i_s8.valid && (i_s8.ctx.kind == ITEM_HDR);
  end

  always_ff @(posedge i_clk) begin
    s9_live_r  <= o_s8_live;
    s10_live_r <= s9_live_r;
  end

  assign o_s10_live = s10_live_r;

  // headers in and verdicts out
  logic [SEQ_W-1:0] sent_r;
  logic [7:0] owed_r;
  logic verdict_take;

  assign verdict_take = i_verdict_valid && i_verdict_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
      owed_r <= '0;
    end else begin
      sent_r <= sent_r + SEQ_W'(verdict_take);
      owed_r <= owed_r + 8'(i_hdr_accept) - 8'(verdict_take);
    end
  end

  assign o_sent_seq = sent_r;
  assign o_owed = owed_r;

  // free-cycle premise
  // a free cycle within three cycles of the previous scan op is of no use to a waiting op, so the
  // premise asks for a free cycle in every min(16, interval - 3) cycles and for the policer part of
  // every scan op
  logic [RUN_W-1:0] busy_run_r;
  logic busy;
  logic premise;

  assign busy = i_hdr_accept || i_sw_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy) begin
      busy_run_r <= '0;
    end else if (busy_run_r != '1) begin
      busy_run_r <= busy_run_r + RUN_W'(1);
    end
  end

  // a warm start has no scan history, so an entry that is already expired in its first cycle has
  // no bound to keep and is left unchecked
  assign premise = !i_warm && !i_scan_short && (busy_run_r < RUN_W'(FREE_WINDOW)) &&
      (({1'b0, busy_run_r} + (RUN_W + 1)'(SCAN_GAP - 1)) < {1'b0, i_scan_interval});

  // release bound
  // every entry keeps the state of its current expired run (wait, premise, largest interval) as it
  // stands in the cycle after the last visit of its set. a set is visited when it is written at s9,
  // by a cursor that takes CHECK_SETS sets a cycle, and by every set in a cycle with reset or a new
  // scan interval. a visit checks every cycle since the previous visit of the set, so a late entry
  // is reported by the next visit, and at the formal size, where the cursor takes every set, in the
  // cycle the bound is passed. the interval cannot change between two visits, because a change
  // visits all sets.
  localparam int CHECK_SETS = (POL_SETS < 16) ? POL_SETS : 16;
  localparam int VISIT_PERIOD = POL_SETS / CHECK_SETS;
  localparam bit CURSOR_ALL = VISIT_PERIOD == 1;
  localparam int CURSOR_W = (VISIT_PERIOD > 1) ? $clog2(VISIT_PERIOD) : 1;
  localparam int RING = 2 * VISIT_PERIOD;
  localparam int RING_W = $clog2(RING);
  localparam int CYCLE_W = RING_W + 2;

  typedef struct packed {
    logic                          started;
    logic                          premise;
    logic [WAIT_W-1:0]             wait_count;
    logic [SCAN_INTERVAL_BITS-1:0] interval;
  } run_t;

  typedef run_t [POL_WAYS-1:0] run_row_t;

  typedef struct packed {
    logic     late;
    logic     lag;
    run_row_t runs;
  } visit_t;

  logic     [           CYCLE_W-1:0] now_r;
  logic     [           MS_BITS-1:0] ms_prev_r;
  logic     [SCAN_INTERVAL_BITS-1:0] interval_r;
  logic     [            WAIT_W-1:0] clean_r;
  logic     [            WAIT_W-1:0] clean_nxt;
  logic     [           CYCLE_W-1:0] tick_ring_r  [    RING];
  logic     [            WAIT_W-1:0] clean_ring_r [    RING];
  logic     [          CURSOR_W-1:0] cursor_r;
  logic     [           CYCLE_W-1:0] visit_cycle_r[POL_SETS];
  logic     [           MS_BITS-1:0] visit_ms_r   [POL_SETS];
  run_row_t                          runs_r       [POL_SETS];
  logic                              sweep;
  logic                              ms_tick;

  assign sweep = !i_rst_n || (i_scan_interval != interval_r);
  assign ms_tick = i_ms != ms_prev_r;
  assign clean_nxt = !premise ? '0 : (clean_r == '1) ? clean_r : clean_r + WAIT_W'(1);

  function automatic logic [WAIT_W-1:0] release_bound(logic [SCAN_INTERVAL_BITS-1:0] interval);
    return WAIT_W'(POL_SETS) * WAIT_W'(interval) + WAIT_W'(RELEASE_MARGIN);
  endfunction

  // the lag form replaces the 15 cycles of the margin by min(16, interval - 3) - 1, the longest
  // wait for a usable free cycle at that interval. it implies the bound and fails at a smaller depth.
  function automatic logic [WAIT_W-1:0] lag_bound(logic [SCAN_INTERVAL_BITS-1:0] interval);
    if (interval < SCAN_INTERVAL_BITS'(FREE_WINDOW + SCAN_GAP - 1)) begin
      return WAIT_W'(POL_SETS + 1) * WAIT_W'(interval) +
          WAIT_W'(RELEASE_MARGIN - FREE_WINDOW - SCAN_GAP + 1);
    end
    return release_bound(interval);
  endfunction

  // the cursor is not reset, so its value is masked to the period
  function automatic logic [POL_SET_W-1:0] cursor_set(int slot);
    return POL_SET_W'(slot * VISIT_PERIOD) + (POL_SET_W'(cursor_r) & POL_SET_W'(VISIT_PERIOD - 1));
  endfunction

  // a run is late in some cycle t since the last visit when its wait in t exceeds the bound and the
  // premise held from its start to t - 1. the earliest such t is the one to test, because the wait
  // grows and the premise only breaks.
  function automatic logic late_since(logic [WAIT_W-1:0] wait_count, logic [WAIT_W-1:0] bound,
                                      logic [CYCLE_W-1:0] gap, logic base_ok,
                                      logic [WAIT_W-1:0] base_age, logic past_only);
    logic [WAIT_W-1:0] back;
    logic [WAIT_W-1:0] clean;
    if (!base_ok || (wait_count <= bound)) begin
      return 1'b0;
    end
    back = wait_count - bound - WAIT_W'(1);
    if (back > WAIT_W'(gap - CYCLE_W'(1))) begin
      back = WAIT_W'(gap - CYCLE_W'(1));
    end
    if (back < WAIT_W'(past_only)) begin
      return 1'b0;
    end
    clean = (back == '0) ? clean_r : clean_ring_r[RING_W'(now_r-CYCLE_W'(1)-CYCLE_W'(back))];
    return clean >= base_age - back;
  endfunction

  function automatic run_row_t after_write(logic [POL_SET_W-1:0] set, run_row_t runs);
    for (int w = 0; w < POL_WAYS; w++) begin
      if (i_pol_wr_en && (i_pol_wr_set == set) &&
          (i_pol_wr_row.way[w] != pol_table_r[set].way[w])) begin
        runs[w] = '0;
      end
    end
    return runs;
  endfunction

  function automatic visit_t visit(logic [POL_SET_W-1:0] set, logic past_only);
    visit_t result;
    logic [CYCLE_W-1:0] gap;
    // with a period of one every set is visited in every cycle, and the constant keeps the rings and
    // the tick lookup out of the formal model
    gap = (VISIT_PERIOD == 1) ? CYCLE_W'(1) : now_r - visit_cycle_r[set];
    result = '0;
    for (int w = 0; w < POL_WAYS; w++) begin
      logic valid;
      logic [MS_BITS-1:0] expiry;
      run_t run;
      logic [WAIT_W-1:0] wait_count;
      logic [WAIT_W-1:0] base_age;
      logic [WAIT_W-1:0] sum;
      logic [CYCLE_W-1:0] tick_age;
      logic base_ok;
      valid = pol_table_r[set].way[w].valid && !pol_table_r[set].way[w].is_static;
      expiry = pol_table_r[set].way[w].expiry;
      run = runs_r[set][w];
      if (valid && !expiry_live(expiry, i_ms)) begin
        if (run.started) begin
          sum = run.wait_count + WAIT_W'(gap - CYCLE_W'(1));
          wait_count = (sum < run.wait_count) ? '1 : sum;
          base_age = WAIT_W'(gap - CYCLE_W'(1));
          base_ok = run.premise;
          if ((gap != CYCLE_W'(1)) && (interval_r > run.interval)) begin
            run.interval = interval_r;
          end
        end else begin
          // the run began in the cycle after the visit, or later at the tick that reached the
          // expiry when the entry was still live at the visit
          wait_count = WAIT_W'(gap - CYCLE_W'(1));
          if (expiry_live(expiry, visit_ms_r[set])) begin
            tick_age = (ms_tick && (expiry == i_ms)) ? '0 : now_r - tick_ring_r[RING_W'(expiry)];
            if (WAIT_W'(tick_age) < wait_count) begin
              wait_count = WAIT_W'(tick_age);
            end
          end
          base_age = wait_count;
          base_ok = 1'b1;
          run.interval = interval_r;
        end
        result.late |= late_since(
            wait_count, release_bound(run.interval), gap, base_ok, base_age, past_only
        );
        result.lag |= late_since(
            wait_count, lag_bound(run.interval), gap, base_ok, base_age, past_only
        );
        run.started = 1'b1;
        run.premise = base_ok && (clean_r >= base_age) && premise;
        run.wait_count = (wait_count == '1) ? wait_count : wait_count + WAIT_W'(1);
        if (i_scan_interval > run.interval) begin
          run.interval = i_scan_interval;
        end
      end else begin
        run = '0;
      end
      result.runs[w] = run;
    end
    return result;
  endfunction

  // where the cursor takes every set in every cycle, the sweeps and write visits repeat its visits
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // the flags only, the runs are stored below
    visit_t result;
    /* verilator lint_on UNUSEDSIGNAL */
    o_release_late = 1'b0;
    o_release_lag  = 1'b0;
    for (int k = 0; k < CHECK_SETS; k++) begin
      result = visit(cursor_set(k), 1'b0);
      o_release_late |= result.late;
      o_release_lag |= result.lag;
    end
    if (!CURSOR_ALL && sweep) begin
      for (int s = 0; s < POL_SETS; s++) begin
        result = visit(POL_SET_W'(s), 1'b0);
        o_release_late |= result.late;
        o_release_lag |= result.lag;
      end
    end
    if (!CURSOR_ALL && i_pol_wr_en) begin
      result = visit(i_pol_wr_set, 1'b0);
      o_release_late |= result.late;
      o_release_lag |= result.lag;
    end
  end

  // time, premise and interval history
  always_ff @(posedge i_clk) begin
    now_r <= now_r + CYCLE_W'(1);
    cursor_r <= cursor_r + CURSOR_W'(1);
    ms_prev_r <= i_ms;
    interval_r <= i_scan_interval;
    clean_r <= clean_nxt;
    clean_ring_r[RING_W'(now_r)] <= clean_nxt;
    if (ms_tick) begin
      tick_ring_r[RING_W'(i_ms)] <= now_r;
    end
  end

  // visits
  // a write that changes a way starts its run afresh, and reset starts every run afresh with the
  // millisecond clock at zero
  always_ff @(posedge i_clk) begin
    /* verilator lint_off UNUSEDSIGNAL */  // the runs only, the flags are taken above
    visit_t result;
    /* verilator lint_on UNUSEDSIGNAL */
    if (!i_rst_n) begin
      for (int s = 0; s < POL_SETS; s++) begin
        visit_cycle_r[s] <= now_r;
        visit_ms_r[s] <= '0;
        runs_r[s] <= '0;
      end
    end else begin
      for (int k = 0; k < CHECK_SETS; k++) begin
        logic [POL_SET_W-1:0] set;
        set = cursor_set(k);
        result = visit(set, 1'b0);
        visit_cycle_r[set] <= now_r;
        visit_ms_r[set] <= i_ms;
        runs_r[set] <= after_write(set, result.runs);
      end
      if (!CURSOR_ALL && sweep) begin
        for (int s = 0; s < POL_SETS; s++) begin
          result = visit(POL_SET_W'(s), 1'b0);
          visit_cycle_r[s] <= now_r;
          visit_ms_r[s] <= i_ms;
          runs_r[s] <= after_write(POL_SET_W'(s), result.runs);
        end
      end
      if (!CURSOR_ALL && i_pol_wr_en) begin
        result = visit(i_pol_wr_set, 1'b0);
        visit_cycle_r[i_pol_wr_set] <= now_r;
        visit_ms_r[i_pol_wr_set] <= i_ms;
        runs_r[i_pol_wr_set] <= after_write(i_pol_wr_set, result.runs);
      end
    end
  end

  // banks in use and the bank each item took at s0
  // the pipeline moves every cycle, so a plain shift register follows every item
  logic started_r;
  logic bank_r;
  logic [CFG_BANKS-1:0] inflight_r;
  logic [CFG_BANKS-1:0] in_use_r;
  cfg_bank_t [CFG_BANKS-1:0] bank_cfg_r;
  logic [PIPE_LAST:1] stage_bank_r;
  action_e [ACTION_STAGE:1][PROFILES-1:0] actions_r;
  action_e [PROFILES-1:0] active_actions;

  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      active_actions[p] = i_bank_cfg[i_bank].profile[p].action;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
    end
    bank_r <= i_bank;
    bank_cfg_r <= i_bank_cfg;
    inflight_r <= i_bank_inflight;
    for (int b = 0; b < CFG_BANKS; b++) begin
      in_use_r[b] <= i_bank_inflight[b] || (i_bank == 1'(b));
    end
    stage_bank_r <= {stage_bank_r[PIPE_LAST-1:1], i_bank};
    actions_r <= {actions_r[ACTION_STAGE-1:1], active_actions};
  end

  assign o_bank_flip_busy = started_r && (i_bank != bank_r) && inflight_r[!bank_r];

  always_comb begin
    o_bank_changed = 1'b0;
    for (int b = 0; b < CFG_BANKS; b++) begin
      o_bank_changed |= started_r && in_use_r[b] && (i_bank_cfg[b] != bank_cfg_r[b]);
    end
  end

  assign o_stage_bank  = stage_bank_r;
  assign o_s10_actions = actions_r[ACTION_STAGE];

`ifndef SYNTHESIS
  // the cycles since the last visit of each set are checked once more when the simulation ends,
  // except the current cycle, which no clocked assertion has sampled
  final begin
    if (i_rst_n) begin
      for (int s = 0; s < POL_SETS; s++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        visit_t result;
        /* verilator lint_on UNUSEDSIGNAL */
        result = visit(POL_SET_W'(s), 1'b1);
        p_release_end :
        assert (!result.late && !result.lag)
        else $error("set %0d holds an entry past its release bound", s);
      end
    end
  end
`endif

endmodule
