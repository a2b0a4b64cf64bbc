module shm_shadow
  import shm_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  // verdict stream
  input  logic                  i_hdr_accept,
  input  logic                  i_verdict_valid,
  input  logic                  i_verdict_ready,
  // table writes at s9
  input  logic                  i_sk_wr_en,
  input  logic [SK_SET_W-1:0]   i_sk_wr_set,
  input  sk_set_t               i_sk_wr_row,
  input  logic                  i_bl_wr_en,
  input  logic [BL_SET_W-1:0]   i_bl_wr_set,
  input  bl_row_t               i_bl_wr_row,
  // item at s8
  input  logic                  i_s8_hdr,
  input  logic [SK_SET_W-1:0]   i_s8_sk_set,
  input  logic [BL_SET_W-1:0]   i_s8_bl_set,
  input  logic [KEY_BITS-1:0]   i_s8_key,
  input  logic [BL_SET_W-1:0]   i_s8_other_set,
  input  logic [KEY_BITS-1:0]   i_s8_other_key,
  input  logic [MS_BITS-1:0]    i_s8_ms,
  // sketch decision at s8
  /* verilator lint_off UNUSEDSIGNAL */  // the rule reads some item and command fields only
  input  item_t                 i_s8,
  input  sw_cmd_t               i_sw_cmd,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                  i_s8_listed,
  input  logic                  i_s8_can_insert,
  input  logic [CNT_W-1:0]      i_s8_threshold,
  input  sk_counts_t            i_s8_counts,
  input  logic                  i_s8_wr_en,
  input  logic [SK_SET_W-1:0]   i_s8_wr_set,
  input  sk_set_t               i_s8_wr_row,
  // scanner premise
  input  logic [MS_BITS-1:0]    i_ms,
  input  logic [11:0]           i_scan_interval,
  input  logic                  i_sw_take,
  input  logic                  i_scan_short,
  // configuration
  input  logic                  i_bank,
  input  logic [1:0]            i_bank_inflight,
  input  action_e               i_action,
  /* verilator lint_off UNUSEDSIGNAL */  // the ones-count uses the low bits only
  input  logic [7:0]            i_threshold,
  /* verilator lint_on UNUSEDSIGNAL */
  // sequential state
  output sk_row_t               o_sk_row,
  output bl_row_t               o_bl_row,
  output logic                  o_s8_live,
  output logic                  o_s10_live,
  output sk_outcome_e           o_sk_outcome,
  output logic                  o_sk_insert_req,
  output logic                  o_sk_retry,
  output logic                  o_sk_decision_ok,
  output logic                  o_sk_write_ok,
  // verdict order
  output logic [SEQ_W-1:0]      o_sent_seq,
  output logic [7:0]            o_owed,
  // release bound
  output logic                  o_release_late,
  output logic                  o_release_lag,
  // commit
  output logic                  o_bank_flip_busy,
  output action_e               o_s10_action,
  output logic [CNT_W-1:0]      o_s8_threshold
);

  localparam int RUN_W = 12;
  localparam int FREE_WINDOW = 16;
  localparam int RELEASE_MARGIN = 23;
  localparam int WAIT_W = $clog2(BL_SETS * (2 ** SCAN_INTERVAL_BITS) + RELEASE_MARGIN + 1);
  localparam int ACTION_STAGE = 10;
  localparam int THRESHOLD_STAGE = 8;

  // tables as a sequential machine holds them
  sk_set_t sk_table_r[SK_SETS];
  bl_row_t bl_table_r[BL_SETS];

  always_ff @(posedge i_clk) begin
    if (i_sk_wr_en) begin
      sk_table_r[i_sk_wr_set] <= i_sk_wr_row;
    end
    if (i_bl_wr_en) begin
      bl_table_r[i_bl_wr_set] <= i_bl_wr_row;
    end
  end

  sk_set_t s8_sketch_set;

  // a cleared claim is told by its valid bit alone, so the tag of an invalid claim may be anything
  function automatic logic same_set(sk_set_t a, sk_set_t b);
    return (a.ways == b.ways) && (a.claim.valid == b.claim.valid) &&
        (!a.claim.valid || (a.claim.tag == b.claim.tag));
  endfunction

  // the item one ahead is writing at s9 while this one is at s8
  assign s8_sketch_set = (i_sk_wr_en && (i_sk_wr_set == i_s8_sk_set)) ? i_sk_wr_row :
      sk_table_r[i_s8_sk_set];
  assign o_sk_row = s8_sketch_set.ways;
  assign o_bl_row = (i_bl_wr_en && (i_bl_wr_set == i_s8_bl_set)) ? i_bl_wr_row :
      bl_table_r[i_s8_bl_set];

  // sketch rule applied to the reference row
  // the ones-counts are the ones carried by the rtl, which f_sketch_counts checks against the row,
  // because a popcount on each side is slow to prove equal
  localparam logic [STAMP_BITS-1:0] AGE_LIMIT = STAMP_BITS'(STAMP_AGE_LIMIT);

  logic                                   overdue;
  logic [SK_WAYS-1:0]                     fresh;
  logic [SK_WAYS-1:0]                     held;
  logic [SK_WAYS-1:0]                     hit;
  logic [SK_WAYS-1:0]                     expired_slot;
  logic [SK_WAYS-1:0][STAMP_BITS-1:0]     age;
  logic [SK_WAYS-1:0][CNT_W-1:0]          held_count;
  logic [BM_BITS-1:0]                     bit_mask;
  logic                                   hit_way;
  logic [SK_WAYS-1:0]                     held_reported;
  logic [CNT_W-1:0]                       third;
  logic [SK_WAYS-1:0]                     established;
  logic [SK_WAYS-1:0]                     active;
  logic                                   claimed;
  logic                                   admitted;
  logic                                   candidate;
  logic                                   refused;
  logic                                   waits;
  logic                                   sw_victim;
  logic                                   target;
  logic                                   sw_target;
  sk_slot_t                               new_slot;
  logic                                   new_bit;
  logic [CNT_W-1:0]                       new_count;
  logic                                   crossing;
  logic                                   hdr_active;
  logic                                   sw_active;
  sk_row_t                                rule_row;
  sk_claim_t                              rule_claim;
  sk_set_t                                rule_sketch_set;
  logic                                   rule_write;
  logic                                   rule_may_write;
  logic                                   rule_write_r;
  logic                                   rule_may_write_r;
  logic [SK_SET_W-1:0]                    rule_set_r;
  sk_set_t                                rule_sketch_set_r;

  always_comb begin
    overdue = (i_s8.hash.sk_set < i_s8.ctx.sweep_pos) ? i_s8.ctx.cur_pass_old :
        i_s8.ctx.prev_pass_old;
    bit_mask = BM_BITS'(1'b1) << i_s8.hash.bit_index;
    for (int w = 0; w < SK_WAYS; w++) begin
      age[w] = i_s8.ctx.epoch - o_sk_row[w].stamp;
      fresh[w] = o_sk_row[w].valid && !overdue && (o_sk_row[w].stamp == i_s8.ctx.epoch);
      held[w] = fresh[w] ||
          (o_sk_row[w].valid && o_sk_row[w].reported && !overdue && (age[w] < AGE_LIMIT));
      hit[w] = held[w] && (o_sk_row[w].fp == i_s8.hash.fp);
      expired_slot[w] = o_sk_row[w].valid && (overdue || (age[w] >= AGE_LIMIT));
      held_count[w] = held[w] ? i_s8_counts[w] : '0;
    end
    hit_way = !hit[0];
    third = i_s8_threshold / CNT_W'(3);
    for (int w = 0; w < SK_WAYS; w++) begin
      held_reported[w] = held[w] && o_sk_row[w].reported;
      established[w] = held_reported[w] || (held[w] && (held_count[w] >= third));
      active[w] = held[w] && (o_sk_row[w].activity != '0);
    end
    if (!held[0]) begin
      sw_victim = 1'b0;
    end else if (!held[1]) begin
      sw_victim = 1'b1;
    end else begin
      sw_victim = held_count[1] < held_count[0];
    end

    // a miss is admitted by its admission bits or by the claim of its set
    claimed = s8_sketch_set.claim.valid &&
        (s8_sketch_set.claim.tag == i_s8.hash.fp[SK_CLAIM_BITS-1:0]);
    admitted = i_s8.hash.admit || claimed;

    // candidate of an admitted miss
    if (!(&held)) begin
      candidate = sw_victim;
    end else if (^held_reported) begin
      candidate = held_reported[0];
    end else if (^established) begin
      candidate = established[0];
    end else if (o_sk_row[0].activity != o_sk_row[1].activity) begin
      candidate = o_sk_row[1].activity < o_sk_row[0].activity;
    end else if (!established[0] && (o_sk_row[0].activity == '0)) begin
      candidate = o_sk_row[0].newest;
    end else begin
      candidate = held_count[1] < held_count[0];
    end
    refused = (&held) && active[candidate];
    waits = refused && !i_s8.hash.admit && established[!candidate];
    target = (|hit) ? hit_way : candidate;
    sw_target = (|hit) ? hit_way : sw_victim;
  end

  assign hdr_active = i_s8.valid && (i_s8.ctx.kind == ITEM_HDR) && !i_s8_listed;
  assign sw_active = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) &&
      ((i_sw_cmd.op == OP_SK_INSERT) || (i_sw_cmd.op == OP_SK_DELETE) ||
       (i_sw_cmd.op == OP_SK_READ));

  // a miss starts a newest slot with a count of one, a hit adds the bit when it is new and raises
  // the activity
  always_comb begin
    new_slot.valid = 1'b1;
    new_slot.reported = 1'b0;
    new_slot.activity = '0;
    new_slot.newest = 1'b1;
    new_slot.stamp = i_s8.ctx.epoch;
    new_slot.fp = i_s8.hash.fp;
    new_slot.bitmap = bit_mask;
    new_bit = !(|(o_sk_row[hit_way].bitmap & bit_mask));
    new_count = CNT_W'(1);
    if (|hit) begin
      new_slot.newest = o_sk_row[hit_way].newest;
      new_slot.activity = o_sk_row[hit_way].activity;
      if (new_bit && (new_slot.activity != SK_ACTIVITY_W'(SK_ACTIVITY_MAX))) begin
        new_slot.activity = new_slot.activity + 1'b1;
      end
      new_slot.bitmap = o_sk_row[hit_way].bitmap | bit_mask;
      new_count = i_s8_counts[hit_way] + CNT_W'(new_bit);
    end
    crossing = new_count >= i_s8_threshold;
  end

  // may_write covers the one case with no rule: a crossing miss whose insert succeeds frees a
  // way that can already be empty
  always_comb begin
    rule_row = o_sk_row;
    rule_claim = s8_sketch_set.claim;
    rule_write = 1'b0;
    rule_may_write = 1'b0;
    o_sk_outcome = SK_SKIPPED;
    o_sk_insert_req = 1'b0;
    o_sk_retry = 1'b0;

    if (hdr_active) begin
      if ((|hit) && o_sk_row[hit_way].reported) begin
        o_sk_outcome = SK_REPORTED;
        o_sk_insert_req = 1'b1;
        o_sk_retry = 1'b1;
        if (i_s8_can_insert) begin
          rule_row[hit_way].valid = 1'b0;
        end else begin
          rule_row[hit_way].stamp = i_s8.ctx.epoch;
        end
      end else if (!i_s8.counted) begin
        o_sk_outcome = SK_SKIPPED;
      end else if ((|hit) || (admitted && !(&held_reported) && !refused)) begin
        o_sk_outcome = crossing ? SK_CROSSING : SK_COUNTED;
        o_sk_insert_req = crossing;
        // a take of a free way leaves the other way at most 1, held or not, and a replacement spends
        // one step of it. both clear the claim
        if (!(|hit)) begin
          rule_row[!target].newest = 1'b0;
          if (!(&held)) begin
            rule_row[!target].activity = SK_ACTIVITY_W'(o_sk_row[!target].activity != '0);
          end else if (o_sk_row[!target].activity != '0) begin
            rule_row[!target].activity = o_sk_row[!target].activity - 1'b1;
          end
          rule_claim = '0;
        end
        if (crossing && i_s8_can_insert) begin
          rule_row[target].valid = 1'b0;
          rule_may_write = 1'b1;
        end else if (!(|hit) || new_bit || crossing) begin
          rule_row[target] = new_slot;
          rule_row[target].reported = crossing;
          // a new slot beside an active holder starts level with it
          if (!(|hit) && !(&held)) begin
            rule_row[target].activity = SK_ACTIVITY_W'(active[!target]);
          end
          rule_write = !(|hit);
        end
      end else begin
        o_sk_outcome = SK_UNTRACKED;
        // a refused miss spends the candidate and leaves its tag in the claim. a miss that only the
        // claim admits waits beside an established way and writes nothing
        if (admitted && !(&held_reported) && !waits) begin
          if (established[!candidate] && !established[candidate]) begin
            rule_row[candidate].activity = '0;
          end else begin
            rule_row[candidate].activity = o_sk_row[candidate].activity - 1'b1;
          end
          rule_claim.valid = 1'b1;
          rule_claim.tag = i_s8.hash.fp[SK_CLAIM_BITS-1:0];
          rule_write = 1'b1;
        end
      end
    end

    if (sw_active) begin
      if (i_sw_cmd.op == OP_SK_INSERT) begin
        rule_row[sw_target] = new_slot;
        rule_row[sw_target].activity = '0;
        rule_row[sw_target].newest = 1'b0;
        rule_row[sw_target].bitmap = i_sw_cmd.bitmap;
        rule_write = 1'b1;
      end else if ((i_sw_cmd.op == OP_SK_DELETE) && (|hit)) begin
        rule_row[hit_way].valid = 1'b0;
      end
    end

    if (i_s8.valid && (i_s8.ctx.kind == ITEM_SCAN) && i_s8.ctx.scan_sk) begin
      for (int w = 0; w < SK_WAYS; w++) begin
        if (expired_slot[w]) begin
          rule_row[w].valid = 1'b0;
        end
      end
    end

    if (i_s8.valid && (i_s8.ctx.kind == ITEM_INIT)) begin
      rule_row = '0;
      rule_claim = '0;
      rule_write = 1'b1;
    end

    rule_sketch_set = '{claim: rule_claim, ways: rule_row};
    rule_write |= !same_set(rule_sketch_set, s8_sketch_set);
    rule_may_write |= rule_write;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rule_write_r <= 1'b0;
      rule_may_write_r <= 1'b0;
    end else begin
      rule_write_r <= rule_write;
      rule_may_write_r <= rule_may_write;
    end
    rule_set_r <= i_s8_sk_set;
    rule_sketch_set_r <= rule_sketch_set;
  end

  // the row decided at s8 is the rule's row, and a row the rule leaves alone is not written
  assign o_sk_decision_ok = (!i_s8_wr_en || rule_may_write) && (!rule_write || i_s8_wr_en) &&
      (!i_s8_wr_en || ((i_s8_wr_set == i_s8_sk_set) && same_set(i_s8_wr_row, rule_sketch_set)));

  // the same for the write at s9
  assign o_sk_write_ok = (!i_sk_wr_en || rule_may_write_r) && (!rule_write_r || i_sk_wr_en) &&
      (!i_sk_wr_en || ((i_sk_wr_set == rule_set_r) && same_set(i_sk_wr_row, rule_sketch_set_r)));

  // live entry of the header key or of its other key
  bl_row_t other_row;
  logic s9_live_r;
  logic s10_live_r;

  assign other_row = (i_bl_wr_en && (i_bl_wr_set == i_s8_other_set)) ? i_bl_wr_row :
      bl_table_r[i_s8_other_set];

  always_comb begin
    o_s8_live = 1'b0;
    for (int w = 0; w < BL_WAYS; w++) begin
      o_s8_live |= o_bl_row[w].valid && (o_bl_row[w].key == i_s8_key) &&
          expiry_live(o_bl_row[w].expiry, i_s8_ms);
      o_s8_live |= other_row[w].valid && (other_row[w].key == i_s8_other_key) &&
          expiry_live(other_row[w].expiry, i_s8_ms);
    end
    o_s8_live &= i_s8_hdr;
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
  // scan ops are SCAN_GAP cycles apart at least, so a free cycle within three cycles of the previous
  // scan op is of no use to a waiting op. the premise therefore asks for a free cycle in every
  // min(16, interval - 3) cycles and for the blacklist part of every scan op.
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

  assign premise = !i_scan_short && (busy_run_r < RUN_W'(FREE_WINDOW)) &&
      (({1'b0, busy_run_r} + (RUN_W + 1)'(SCAN_GAP - 1)) < {1'b0, i_scan_interval});

  // release bound
  // every entry keeps the state of its current expired run (wait, premise, largest interval) as it
  // stands in the cycle after the last visit of its set. a set is visited when it is written at s9,
  // by a cursor that takes CHECK_SETS sets a cycle, and by every set in a cycle with reset or a new
  // scan interval. a visit checks every cycle since the previous visit of the set, so a late entry
  // is reported by the next visit, and at the formal size, where the cursor takes every set, in the
  // cycle the bound is passed. the interval cannot change between two visits, because a change
  // visits all sets.
  localparam int CHECK_SETS = (BL_SETS < 16) ? BL_SETS : 16;
  localparam int VISIT_PERIOD = BL_SETS / CHECK_SETS;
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

  typedef run_t [BL_WAYS-1:0] run_row_t;

  typedef struct packed {
    logic     late;
    logic     lag;
    run_row_t runs;
  } visit_t;

  logic [CYCLE_W-1:0]            now_r;
  logic [MS_BITS-1:0]            ms_prev_r;
  logic [SCAN_INTERVAL_BITS-1:0] interval_r;
  logic [WAIT_W-1:0]             clean_r;
  logic [WAIT_W-1:0]             clean_nxt;
  logic [CYCLE_W-1:0]            tick_ring_r  [RING];
  logic [WAIT_W-1:0]             clean_ring_r [RING];
  logic [CURSOR_W-1:0]           cursor_r;
  logic [CYCLE_W-1:0]            visit_cycle_r[BL_SETS];
  logic [MS_BITS-1:0]            visit_ms_r   [BL_SETS];
  run_row_t                      runs_r       [BL_SETS];
  logic                          sweep;
  logic                          ms_tick;

  assign sweep = !i_rst_n || (i_scan_interval != interval_r);
  assign ms_tick = i_ms != ms_prev_r;
  assign clean_nxt = !premise ? '0 : (clean_r == '1) ? clean_r : clean_r + WAIT_W'(1);

  function automatic logic [WAIT_W-1:0] release_bound(logic [SCAN_INTERVAL_BITS-1:0] interval);
    return WAIT_W'(BL_SETS) * WAIT_W'(interval) + WAIT_W'(RELEASE_MARGIN);
  endfunction

  // the lag form replaces the 15 cycles of the margin by min(16, interval - 3) - 1, the longest
  // wait for a usable free cycle at that interval. it implies the bound and fails at a smaller depth.
  function automatic logic [WAIT_W-1:0] lag_bound(logic [SCAN_INTERVAL_BITS-1:0] interval);
    if (interval < SCAN_INTERVAL_BITS'(FREE_WINDOW + SCAN_GAP - 1)) begin
      return WAIT_W'(BL_SETS + 1) * WAIT_W'(interval) +
          WAIT_W'(RELEASE_MARGIN - FREE_WINDOW - SCAN_GAP + 1);
    end
    return release_bound(interval);
  endfunction

  // the cursor is not reset, so its value is masked to the period
  function automatic logic [BL_SET_W-1:0] cursor_set(int slot);
    return BL_SET_W'(slot * VISIT_PERIOD) + (BL_SET_W'(cursor_r) & BL_SET_W'(VISIT_PERIOD - 1));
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
    if (gap == CYCLE_W'(1)) begin
      return !past_only;
    end
    back = wait_count - bound - WAIT_W'(1);
    if (back > WAIT_W'(gap - CYCLE_W'(1))) begin
      back = WAIT_W'(gap - CYCLE_W'(1));
    end
    if (back < WAIT_W'(past_only)) begin
      return 1'b0;
    end
    clean = (back == '0) ? clean_r :
        clean_ring_r[RING_W'(now_r - CYCLE_W'(1) - CYCLE_W'(back))];
    return clean >= base_age - back;
  endfunction

  function automatic run_row_t after_write(logic [BL_SET_W-1:0] set, run_row_t runs);
    for (int w = 0; w < BL_WAYS; w++) begin
      if (i_bl_wr_en && (i_bl_wr_set == set) && (i_bl_wr_row[w] != bl_table_r[set][w])) begin
        runs[w] = '0;
      end
    end
    return runs;
  endfunction

  function automatic visit_t visit(logic [BL_SET_W-1:0] set, logic past_only);
    visit_t result;
    logic [CYCLE_W-1:0] gap;
    // with a period of one every set is visited in every cycle, and the constant keeps the rings and
    // the tick lookup out of the formal model
    gap = (VISIT_PERIOD == 1) ? CYCLE_W'(1) : now_r - visit_cycle_r[set];
    result = '0;
    for (int w = 0; w < BL_WAYS; w++) begin
      logic valid;
      logic [31:0] expiry;
      run_t run;
      logic [WAIT_W-1:0] wait_count;
      logic [WAIT_W-1:0] base_age;
      logic [WAIT_W-1:0] sum;
      logic [CYCLE_W-1:0] tick_age;
      logic base_ok;
      valid = bl_table_r[set][w].valid;
      expiry = bl_table_r[set][w].expiry;
      run = runs_r[set][w];
      if (valid && !expiry_live(expiry, i_ms)) begin
        if (run.started) begin
          sum = run.wait_count + WAIT_W'(gap - CYCLE_W'(1));
          wait_count = ((gap == CYCLE_W'(1)) || (sum >= run.wait_count)) ? sum : '1;
          base_age = WAIT_W'(gap - CYCLE_W'(1));
          base_ok = run.premise;
          if ((gap != CYCLE_W'(1)) && (interval_r > run.interval)) begin
            run.interval = interval_r;
          end
        end else begin
          // the run began in the cycle after the visit, or later at the tick that reached the
          // expiry when the entry was still live at the visit
          wait_count = WAIT_W'(gap - CYCLE_W'(1));
          if ((gap != CYCLE_W'(1)) && expiry_live(expiry, visit_ms_r[set])) begin
            tick_age = (ms_tick && (expiry == i_ms)) ? '0 : now_r - tick_ring_r[RING_W'(expiry)];
            if (WAIT_W'(tick_age) < wait_count) begin
              wait_count = WAIT_W'(tick_age);
            end
          end
          base_age = wait_count;
          base_ok = 1'b1;
          run.interval = interval_r;
        end
        result.late |= late_since(wait_count, release_bound(run.interval), gap, base_ok, base_age,
                                  past_only);
        result.lag |= late_since(wait_count, lag_bound(run.interval), gap, base_ok, base_age,
                                 past_only);
        run.started = 1'b1;
        run.premise = base_ok && ((gap == CYCLE_W'(1)) || (clean_r >= base_age)) && premise;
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
      o_release_lag  |= result.lag;
    end
    if (!CURSOR_ALL && sweep) begin
      for (int s = 0; s < BL_SETS; s++) begin
        result = visit(BL_SET_W'(s), 1'b0);
        o_release_late |= result.late;
        o_release_lag  |= result.lag;
      end
    end
    if (!CURSOR_ALL && i_bl_wr_en) begin
      result = visit(i_bl_wr_set, 1'b0);
      o_release_late |= result.late;
      o_release_lag  |= result.lag;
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
      for (int s = 0; s < BL_SETS; s++) begin
        visit_cycle_r[s] <= now_r;
        visit_ms_r[s] <= '0;
        runs_r[s] <= '0;
      end
    end else begin
      for (int k = 0; k < CHECK_SETS; k++) begin
        logic [BL_SET_W-1:0] set;
        set = cursor_set(k);
        result = visit(set, 1'b0);
        visit_cycle_r[set] <= now_r;
        visit_ms_r[set] <= i_ms;
        runs_r[set] <= after_write(set, result.runs);
      end
      if (!CURSOR_ALL && sweep) begin
        for (int s = 0; s < BL_SETS; s++) begin
          result = visit(BL_SET_W'(s), 1'b0);
          visit_cycle_r[s] <= now_r;
          visit_ms_r[s] <= i_ms;
          runs_r[s] <= after_write(BL_SET_W'(s), result.runs);
        end
      end
      if (!CURSOR_ALL && i_bl_wr_en) begin
        result = visit(i_bl_wr_set, 1'b0);
        visit_cycle_r[i_bl_wr_set] <= now_r;
        visit_ms_r[i_bl_wr_set] <= i_ms;
        runs_r[i_bl_wr_set] <= after_write(i_bl_wr_set, result.runs);
      end
    end
  end

  // bank flips and the settings each item sampled at s0
  logic bank_r;
  logic [1:0] inflight_r;
  logic started_r;
  logic [ACTION_STAGE:1][1:0] action_r;
  logic [THRESHOLD_STAGE:1][CNT_W-1:0] threshold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else begin
      started_r <= 1'b1;
    end
    bank_r <= i_bank;
    inflight_r <= i_bank_inflight;
    action_r <= {action_r[ACTION_STAGE-1:1], i_action};
    threshold_r <= {threshold_r[THRESHOLD_STAGE-1:1], i_threshold[CNT_W-1:0]};
  end

  assign o_bank_flip_busy = started_r && (i_bank != bank_r) && inflight_r[!bank_r];
  assign o_s10_action = action_e'(action_r[ACTION_STAGE]);
  assign o_s8_threshold = threshold_r[THRESHOLD_STAGE];

`ifndef SYNTHESIS
  // the cycles since the last visit of each set are checked once more when the simulation ends,
  // except the current cycle, which no clocked assertion has sampled
  final begin
    if (i_rst_n) begin
      for (int s = 0; s < BL_SETS; s++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        visit_t result;
        /* verilator lint_on UNUSEDSIGNAL */
        result = visit(BL_SET_W'(s), 1'b1);
        p_release_end :
        assert (!result.late && !result.lag)
        else $error("set %0d holds an entry past its release bound", s);
      end
    end
  end
`endif

endmodule
