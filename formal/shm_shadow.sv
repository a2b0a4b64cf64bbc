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
  input  sk_row_t               i_sk_wr_row,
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
  input  sk_row_t               i_s8_wr_row,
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
  sk_row_t sk_table_r[SK_SETS];
  bl_row_t bl_table_r[BL_SETS];

  always_ff @(posedge i_clk) begin
    if (i_sk_wr_en) begin
      sk_table_r[i_sk_wr_set] <= i_sk_wr_row;
    end
    if (i_bl_wr_en) begin
      bl_table_r[i_bl_wr_set] <= i_bl_wr_row;
    end
  end

  // the item one ahead is writing at s9 while this one is at s8
  assign o_sk_row = (i_sk_wr_en && (i_sk_wr_set == i_s8_sk_set)) ? i_sk_wr_row :
      sk_table_r[i_s8_sk_set];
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
  logic                                   victim;
  logic                                   sw_victim;
  logic                                   target;
  logic                                   sw_target;
  sk_slot_t                               new_slot;
  logic [CNT_W-1:0]                       new_count;
  logic                                   crossing;
  logic                                   hdr_active;
  logic                                   sw_active;
  sk_row_t                                rule_row;
  logic                                   rule_write;
  logic                                   rule_may_write;
  logic                                   rule_write_r;
  logic                                   rule_may_write_r;
  logic [SK_SET_W-1:0]                    rule_set_r;
  sk_row_t                                rule_row_r;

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
    held_reported[0] = held[0] && o_sk_row[0].reported;
    held_reported[1] = held[1] && o_sk_row[1].reported;
    if (!held[0]) begin
      sw_victim = 1'b0;
    end else if (!held[1]) begin
      sw_victim = 1'b1;
    end else begin
      sw_victim = held_count[1] < held_count[0];
    end
    victim = (&held && (^held_reported)) ? held_reported[0] : sw_victim;
    target = (|hit) ? hit_way : victim;
    sw_target = (|hit) ? hit_way : sw_victim;
  end

  assign hdr_active = i_s8.valid && (i_s8.ctx.kind == ITEM_HDR) && !i_s8_listed;
  assign sw_active = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) &&
      ((i_sw_cmd.op == OP_SK_INSERT) || (i_sw_cmd.op == OP_SK_DELETE) ||
       (i_sw_cmd.op == OP_SK_READ));

  // a miss starts a count of one, a hit adds the bit when it is new
  always_comb begin
    new_slot.valid = 1'b1;
    new_slot.reported = 1'b0;
    new_slot.stamp = i_s8.ctx.epoch;
    new_slot.fp = i_s8.hash.fp;
    new_slot.bitmap = bit_mask;
    new_count = CNT_W'(1);
    if (|hit) begin
      new_slot.bitmap = o_sk_row[hit_way].bitmap | bit_mask;
      new_count = i_s8_counts[hit_way] + CNT_W'(!(|(o_sk_row[hit_way].bitmap & bit_mask)));
    end
    crossing = new_count >= i_s8_threshold;
  end

  // may_write covers the one case with no rule: a crossing miss whose insert succeeds frees a
  // victim that can already be empty
  always_comb begin
    rule_row = o_sk_row;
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
      end else if ((|hit) || (i_s8.hash.admit && !(&held_reported))) begin
        o_sk_outcome = crossing ? SK_CROSSING : SK_COUNTED;
        o_sk_insert_req = crossing;
        if (crossing && i_s8_can_insert) begin
          rule_row[target].valid = 1'b0;
          rule_may_write = 1'b1;
        end else begin
          rule_row[target] = new_slot;
          rule_row[target].reported = crossing;
          rule_write = !(|hit);
        end
      end else begin
        o_sk_outcome = SK_UNTRACKED;
      end
    end

    if (sw_active) begin
      if (i_sw_cmd.op == OP_SK_INSERT) begin
        rule_row[sw_target] = new_slot;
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
      rule_write = 1'b1;
    end

    rule_write |= rule_row != o_sk_row;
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
    rule_row_r <= rule_row;
  end

  // the row decided at s8 is the rule's row, and a row the rule leaves alone is not written
  assign o_sk_decision_ok = (!i_s8_wr_en || rule_may_write) && (!rule_write || i_s8_wr_en) &&
      (!i_s8_wr_en || ((i_s8_wr_set == i_s8_sk_set) && (i_s8_wr_row == rule_row)));

  // the same for the write at s9
  assign o_sk_write_ok = (!i_sk_wr_en || rule_may_write_r) && (!rule_write_r || i_sk_wr_en) &&
      (!i_sk_wr_en || ((i_sk_wr_set == rule_set_r) && (i_sk_wr_row == rule_row_r)));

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
  // the wait of an entry runs from the first cycle in which it reads as expired, so a write that
  // puts another entry into the way (a refresh or replacement that is expired on arrival) restarts it
  logic [BL_SETS-1:0][BL_WAYS-1:0] expired;
  logic [BL_SETS-1:0][BL_WAYS-1:0] replaced;
  logic [BL_SETS-1:0][BL_WAYS-1:0][WAIT_W-1:0] wait_r;
  logic [BL_SETS-1:0][BL_WAYS-1:0] premise_r;
  logic [BL_SETS-1:0][BL_WAYS-1:0][11:0] interval_r;
  logic [BL_SETS-1:0][BL_WAYS-1:0][WAIT_W-1:0] bound;
  logic [BL_SETS-1:0][BL_WAYS-1:0][WAIT_W-1:0] lag_bound;
  logic [BL_SETS-1:0][BL_WAYS-1:0] checked;

  // the lag form replaces the 15 cycles of the margin by min(16, interval - 3) - 1, the longest
  // wait for a usable free cycle at that interval. it implies the bound and fails at a smaller depth.
  always_comb begin
    o_release_late = 1'b0;
    o_release_lag  = 1'b0;
    for (int s = 0; s < BL_SETS; s++) begin
      for (int w = 0; w < BL_WAYS; w++) begin
        expired[s][w] = bl_table_r[s][w].valid && !expiry_live(bl_table_r[s][w].expiry, i_ms);
        replaced[s][w] = i_bl_wr_en && (i_bl_wr_set == BL_SET_W'(s)) &&
            (i_bl_wr_row[w] != bl_table_r[s][w]);
        checked[s][w] = expired[s][w] && premise_r[s][w];
        bound[s][w] = WAIT_W'(BL_SETS) * WAIT_W'(interval_r[s][w]) + WAIT_W'(RELEASE_MARGIN);
        if (interval_r[s][w] < SCAN_INTERVAL_BITS'(FREE_WINDOW + SCAN_GAP - 1)) begin
          lag_bound[s][w] = WAIT_W'(BL_SETS + 1) * WAIT_W'(interval_r[s][w]) +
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
    for (int s = 0; s < BL_SETS; s++) begin
      for (int w = 0; w < BL_WAYS; w++) begin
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

endmodule
