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
  // the wait of an entry runs from the first cycle in which it reads as expired, and a write that
  // puts another entry into the way restarts it, because a reused or replaced entry can be expired
  // on arrival
  logic [POL_SETS-1:0][POL_WAYS-1:0]                         expired;
  logic [POL_SETS-1:0][POL_WAYS-1:0]                         replaced;
  logic [POL_SETS-1:0][POL_WAYS-1:0][            WAIT_W-1:0] wait_r;
  logic [POL_SETS-1:0][POL_WAYS-1:0]                         premise_r;
  logic [POL_SETS-1:0][POL_WAYS-1:0][SCAN_INTERVAL_BITS-1:0] interval_r;
  logic [POL_SETS-1:0][POL_WAYS-1:0][            WAIT_W-1:0] bound;
  logic [POL_SETS-1:0][POL_WAYS-1:0][            WAIT_W-1:0] lag_bound;
  logic [POL_SETS-1:0][POL_WAYS-1:0]                         checked;

  // the lag form replaces the 15 cycles of the margin by min(16, interval - 3) - 1, the longest
  // wait for a usable free cycle at that interval. it implies the bound and fails at a smaller depth.
  always_comb begin
    o_release_late = 1'b0;
    o_release_lag  = 1'b0;
    for (int s = 0; s < POL_SETS; s++) begin
      for (int w = 0; w < POL_WAYS; w++) begin
        expired[s][w] = pol_table_r[s].way[w].valid && !entry_live(pol_table_r[s].way[w], i_ms);
        replaced[s][w] = i_pol_wr_en && (i_pol_wr_set == POL_SET_W'(s)) &&
            (i_pol_wr_row.way[w] != pol_table_r[s].way[w]);
        checked[s][w] = expired[s][w] && premise_r[s][w];
        bound[s][w] = WAIT_W'(POL_SETS) * WAIT_W'(interval_r[s][w]) + WAIT_W'(RELEASE_MARGIN);
        if (interval_r[s][w] < SCAN_INTERVAL_BITS'(FREE_WINDOW + SCAN_GAP - 1)) begin
          lag_bound[s][w] = WAIT_W'(POL_SETS + 1) * WAIT_W'(interval_r[s][w]) +
              WAIT_W'(RELEASE_MARGIN - FREE_WINDOW - SCAN_GAP + 1);
        end else begin
          lag_bound[s][w] = bound[s][w];
        end
        o_release_late |= checked[s][w] && (wait_r[s][w] > bound[s][w]);
        o_release_lag |= checked[s][w] && (wait_r[s][w] > lag_bound[s][w]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < POL_SETS; s++) begin
      for (int w = 0; w < POL_WAYS; w++) begin
        if (!i_rst_n || !expired[s][w] || replaced[s][w]) begin
          wait_r[s][w] <= '0;
          premise_r[s][w] <= 1'b1;
          interval_r[s][w] <= i_scan_interval;
        end else begin
          if (wait_r[s][w] != '1) begin
            wait_r[s][w] <= wait_r[s][w] + WAIT_W'(1);
          end
          premise_r[s][w] <= premise_r[s][w] && premise;
          if (i_scan_interval > interval_r[s][w]) begin
            interval_r[s][w] <= i_scan_interval;
          end
        end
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

endmodule
