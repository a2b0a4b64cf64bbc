module shm_syn_shadow
  import shm_syn_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    // starting table of a formal run, unused in simulation where reset and initialization empty it
    input  logic                                                 i_load,
    // table writes at s21
    input  logic           [      SUBTABLES-1:0]                 i_wr_en,
    input  logic           [      SUBTABLES-1:0][     SET_W-1:0] i_wr_set,
    input  flow_row_t      [      SUBTABLES-1:0]                 i_wr_row,
    // records at s21
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind and place of a record are counted
    input  record_t        [  RECS_PER_ITEM-1:0]                 i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  RECS_PER_ITEM-1:0]                 i_rec_valid,
    // item at s19
    input  logic                                                 i_s19_valid,
    input  logic           [      TIMEOUT_W-1:0]                 i_s19_idle_ms,
    input  logic           [      TIMEOUT_W-1:0]                 i_s19_close_ms,
    // item at s20
    input  logic                                                 i_s20_valid,
    input  item_kind_e                                           i_s20_kind,
    input  logic                                                 i_s20_lookup,
    input  logic           [     SCAN_POS_W-1:0]                 i_s20_maint_pos,
    input  logic           [         HASH_W-1:0]                 i_s20_hash,
    input  logic           [        MS_BITS-1:0]                 i_s20_ms,
    // scanner premise
    /* verilator lint_off UNUSEDSIGNAL */  // the release wait is kept at the formal size only
    input  logic           [        MS_BITS-1:0]                 i_ms,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [SCAN_INTERVAL_W-1:0]                 i_scan_interval,
    input  logic                                                 i_busy,
    input  logic                                                 i_scan_due,
    input  logic           [    EVT_COUNT_W-1:0]                 i_evt_count,
    // sequential state that the item at s20 sees
    output logic           [      SUBTABLES-1:0]                 o_reads,
    output logic           [      SUBTABLES-1:0][     SET_W-1:0] o_set,
    output logic           [      SUBTABLES-1:0][      FP_W-1:0] o_fp,
    output flow_row_t      [      SUBTABLES-1:0]                 o_row,
    output logic           [      SUBTABLES-1:0][      WAYS-1:0] o_match,
    output logic           [      SUBTABLES-1:0][      WAYS-1:0] o_live,
    output logic           [      SUBTABLES-1:0][      WAYS-1:0] o_refresh,
    output logic                                                 o_hit,
    output flow_entry_t                                          o_hit_entry,
    output logic                                                 o_full,
    // no flow in two ways after the writes of this cycle
    output logic                                                 o_flows_once,
    // release bound
    output logic                                                 o_release_late,
    output logic                                                 o_release_lag,
    // records pair with the valid bits of every way
    output logic                                                 o_records_ok
);

  localparam int CELLS = SUBTABLES * SETS * WAYS;
  localparam int BUSY_MAX = 15;
  localparam int EVT_ROOM_MAX = 18;
  localparam int RELEASE_PIPE = STAGE_WRITE;
  localparam int WAIT_W = $clog2(SCAN_OPS * SCAN_INTERVAL_MAX + 64);
  localparam int TALLY_W = 2;

  typedef logic [SET_W-1:0] set_t;

  // the set bits of sub-table t sit above bit t * SET_BITS of the flow hash, and the fingerprint
  // keeps the hash bits on either side of them
  function automatic set_t set_of(logic [HASH_W-1:0] hash, int t);
    return (SET_BITS == 0) ? '0 : set_t'(hash >> (SET_BITS * t));
  endfunction

  function automatic logic [FP_W-1:0] fp_of(logic [HASH_W-1:0] hash, int t);
    logic [HASH_W-1:0] below;
    below = (HASH_W'(1) << (SET_BITS * t)) - HASH_W'(1);
    return FP_W'((hash & below) | ((hash >> SET_BITS) & ~below));
  endfunction

  // flow hash of an entry, rebuilt from its place and fingerprint
  function automatic logic [HASH_W-1:0] hash_of(int t, set_t set, logic [FP_W-1:0] fp);
    logic [HASH_W-1:0] below;
    logic [HASH_W-1:0] wide_fp;
    below = (HASH_W'(1) << (SET_BITS * t)) - HASH_W'(1);
    wide_fp = HASH_W'(fp);
    return (wide_fp & below) | ((HASH_W'(set) << (SET_BITS * t)) & ~below) |
        ((wide_fp & ~below) << SET_BITS);
  endfunction

  function automatic logic live_at(logic [MS_BITS-1:0] expiry, logic [MS_BITS-1:0] now);
    logic signed [MS_BITS-1:0] left;
    left = $signed(expiry - now);
    return left > 0;
  endfunction

  // refreshed when less than seven eighths of the timeout is left, with an eighth rounded down
  function automatic logic refresh_due(logic [MS_BITS-1:0] expiry, logic [MS_BITS-1:0] now,
                                       logic [TIMEOUT_W-1:0] timeout);
    logic [MS_BITS-1:0] left;
    logic [MS_BITS-1:0] limit;
    left  = expiry - now;
    limit = MS_BITS'(timeout) - MS_BITS'(timeout / 8);
    return left < limit;
  endfunction

  // table as a sequential machine holds it
  flow_row_t table_r[SUBTABLES][SETS];

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < SUBTABLES; t++) begin
      if (i_wr_en[t]) begin
        table_r[t][i_wr_set[t]] <= i_wr_row[t];
      end
    end
  end

  // the row of sub-table t and set s after the writes of this cycle
  function automatic flow_row_t row_after(int t, set_t set);
    return (i_wr_en[t] && (i_wr_set[t] == set)) ? i_wr_row[t] : table_r[t][set];
  endfunction

  // timeouts of the item, as it took them at s19
  logic [TIMEOUT_W-1:0] s20_idle_ms_r;
  logic [TIMEOUT_W-1:0] s20_close_ms_r;

  always_ff @(posedge i_clk) begin
    if (i_s19_valid) begin
      s20_idle_ms_r  <= i_s19_idle_ms;
      s20_close_ms_r <= i_s19_close_ms;
    end
  end

  // item at s20
  // the item one ahead writes at s21 in this cycle, and every older item has written already
  logic s20_scan;
  logic s20_lookup;
  logic [SUB_W-1:0] s20_scan_subtable;

  assign s20_scan = i_s20_valid && (i_s20_kind == ITEM_SCAN);
  assign s20_lookup = i_s20_valid && i_s20_lookup &&
      ((i_s20_kind == ITEM_HDR) || (i_s20_kind == ITEM_SW));
  assign s20_scan_subtable = i_s20_maint_pos[SCAN_POS_W-1-:SUB_W];

  // scan op p visits set p mod SETS of sub-table p / SETS
  set_t scan_set;

  if (SET_BITS > 0) begin : g_scan_set
    assign scan_set = i_s20_maint_pos[SET_BITS-1:0];
  end else begin : g_one_set
    assign scan_set = '0;
  end

  always_comb begin
    o_hit = 1'b0;
    o_hit_entry = '0;
    o_full = 1'b1;
    for (int t = 0; t < SUBTABLES; t++) begin
      o_reads[t] = s20_lookup || (s20_scan && (s20_scan_subtable == SUB_W'(t)));
      o_set[t] = s20_scan ? scan_set : set_of(i_s20_hash, t);
      o_fp[t] = fp_of(i_s20_hash, t);
      o_row[t] = row_after(t, o_set[t]);
      for (int w = 0; w < WAYS; w++) begin
        o_match[t][w] = o_reads[t] && o_row[t][w].valid && (o_row[t][w].fp == o_fp[t]);
        o_live[t][w] = o_reads[t] && o_row[t][w].valid && live_at(o_row[t][w].expiry, i_s20_ms);
        case (o_row[t][w].phase)
          PHASE_OPEN: o_refresh[t][w] = refresh_due(o_row[t][w].expiry, i_s20_ms, s20_idle_ms_r);
          PHASE_CLOSING:
          o_refresh[t][w] = refresh_due(o_row[t][w].expiry, i_s20_ms, s20_close_ms_r);
          default: o_refresh[t][w] = 1'b0;
        endcase
        if (o_match[t][w] && o_live[t][w]) begin
          o_hit = 1'b1;
          o_hit_entry = o_row[t][w];
        end
        if (o_reads[t] && !o_live[t][w]) begin
          o_full = 1'b0;
        end
      end
    end
  end

  // no flow twice
  // every way written in this cycle is compared with every way of its flow's candidate sets
  logic      [SUBTABLES-1:0][WAYS-1:0][HASH_W-1:0]       written_flow;
  flow_row_t [SUBTABLES-1:0][WAYS-1:0][SUBTABLES-1:0]    candidate_row;
  logic      [SUBTABLES-1:0][WAYS-1:0][SUBTABLES-1:0][WAYS-1:0] twice;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        written_flow[t][w] = hash_of(t, i_wr_set[t], i_wr_row[t][w].fp);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        for (int u = 0; u < SUBTABLES; u++) begin
          candidate_row[t][w][u] = row_after(u, set_of(written_flow[t][w], u));
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        for (int u = 0; u < SUBTABLES; u++) begin
          for (int v = 0; v < WAYS; v++) begin
            twice[t][w][u][v] = i_wr_en[t] && i_wr_row[t][w].valid && ((u != t) || (v != w)) &&
                candidate_row[t][w][u][v].valid &&
                (candidate_row[t][w][u][v].fp == fp_of(written_flow[t][w], u));
          end
        end
      end
    end
  end

  assign o_flows_once = twice == '0;

  // records
  // every way has had one insert record more than release records exactly while it is valid.
  // the tally is kept per way and checked at the ways that a record or a write touches.
  typedef struct packed {
    logic [SUB_W-1:0] subtable;
    set_t             set;
    logic [WAY_W-1:0] way;
  } cell_t;

  logic  [TALLY_W-1:0] made_r                                  [SUBTABLES][SETS][WAYS];
  cell_t [RECS_PER_ITEM-1:0]                  rec_cell;
  logic  [RECS_PER_ITEM-1:0][TALLY_W-1:0]     rec_step;
  logic  [RECS_PER_ITEM-1:0][TALLY_W-1:0]     rec_made;
  logic  [RECS_PER_ITEM-1:0]                  rec_ok;
  logic  [SUBTABLES-1:0][WAYS-1:0]            write_ok;

  always_comb begin
    for (int r = 0; r < RECS_PER_ITEM; r++) begin
      rec_cell[r].subtable = SUB_W'(i_rec[r].subtable);
      rec_cell[r].set = set_t'(i_rec[r].set);
      rec_cell[r].way = WAY_W'(i_rec[r].way);
      rec_step[r] = '0;
      if (i_rec_valid[r] && (i_rec[r].kind == REC_INSERT)) begin
        rec_step[r] = TALLY_W'(1);
      end
      if (i_rec_valid[r] && (i_rec[r].kind == REC_RELEASE)) begin
        rec_step[r] = '1;
      end
    end

    // tally of the way of each record after every record of this cycle
    for (int r = 0; r < RECS_PER_ITEM; r++) begin
      rec_made[r] = made_r[rec_cell[r].subtable][rec_cell[r].set][rec_cell[r].way];
      for (int q = 0; q < RECS_PER_ITEM; q++) begin
        if (rec_cell[q] == rec_cell[r]) begin
          rec_made[r] += rec_step[q];
        end
      end
      rec_ok[r] = (rec_step[r] == '0) || (rec_made[r] ==
          TALLY_W'(row_after(int'(rec_cell[r].subtable), rec_cell[r].set)[rec_cell[r].way].valid));
    end

    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        logic [TALLY_W-1:0] tally;
        tally = made_r[t][i_wr_set[t]][w];
        for (int q = 0; q < RECS_PER_ITEM; q++) begin
          if (rec_cell[q] == {SUB_W'(t), i_wr_set[t], WAY_W'(w)}) begin
            tally += rec_step[q];
          end
        end
        write_ok[t][w] = !i_wr_en[t] || (tally == TALLY_W'(i_wr_row[t][w].valid));
      end
    end

    o_records_ok = (&rec_ok) && (&write_ok);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < SUBTABLES; t++) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            made_r[t][s][w] <= '0;
          end
        end
      end
    end else if (i_load) begin
      for (int t = 0; t < SUBTABLES; t++) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            made_r[t][s][w] <= TALLY_W'(table_r[t][s][w].valid);
          end
        end
      end
    end else begin
      for (int r = 0; r < RECS_PER_ITEM; r++) begin
        if (rec_step[r] != '0) begin
          made_r[rec_cell[r].subtable][rec_cell[r].set][rec_cell[r].way] <= rec_made[r];
        end
      end
    end
  end

  // release bound
  // an entry expires in the first cycle in which it is valid and not live at the millisecond
  // clock, and is released when a write at s21 changes its way. the wait of every expired entry
  // is checked against one pass of scan ops plus the pipeline, under the premise that free cycles
  // and event room come.
  /* verilator lint_off UNUSEDSIGNAL */  // read by the release wait at the formal size only
  logic [SCAN_INTERVAL_W-1:0] interval_prev_r;
  logic premise;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [4:0] busy_run_r;
  logic [4:0] busy_run;

  always_comb begin
    busy_run = i_busy ? ((busy_run_r == 5'd31) ? busy_run_r : busy_run_r + 5'd1) : '0;
    premise = (int'(busy_run) <= BUSY_MAX) &&
        (32'(busy_run) + 32'd4 <= 32'(i_scan_interval)) &&
        !(i_scan_due && (int'(i_evt_count) > EVT_ROOM_MAX));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_run_r <= '0;
    end else begin
      busy_run_r <= busy_run;
    end
    interval_prev_r <= i_scan_interval;
  end

  if (CELLS <= 64) begin : g_release
    logic [CELLS-1:0] waiting_r;
    logic [CELLS-1:0] kept_r;
    logic [CELLS-1:0][WAIT_W-1:0] wait_r;
    logic [CELLS-1:0][SCAN_INTERVAL_W-1:0] interval_r;
    logic [CELLS-1:0] late;
    logic [CELLS-1:0] lag;
    logic [CELLS-1:0] waiting_nxt;
    logic [CELLS-1:0] kept_nxt;
    logic [CELLS-1:0][WAIT_W-1:0] wait_nxt;
    logic [CELLS-1:0][SCAN_INTERVAL_W-1:0] interval_nxt;

    always_comb begin
      for (int t = 0; t < SUBTABLES; t++) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            int c;
            flow_entry_t entry;
            logic expired;
            logic changed;
            logic [SCAN_INTERVAL_W-1:0] interval;
            logic [WAIT_W+1:0] bound;
            logic [WAIT_W+1:0] lag_bound;
            logic [SCAN_INTERVAL_W-1:0] gap;
            c = (t * SETS + s) * WAYS + w;
            entry = table_r[t][s][w];
            expired = entry.valid && !live_at(entry.expiry, i_ms);
            changed = i_wr_en[t] && (i_wr_set[t] == set_t'(s)) && (i_wr_row[t][w] != entry);

            // the run starts with the largest interval of the cycle before and this one
            if (waiting_r[c]) begin
              wait_nxt[c] = (wait_r[c] == '1) ? wait_r[c] : wait_r[c] + WAIT_W'(1);
              interval = (i_scan_interval > interval_r[c]) ? i_scan_interval : interval_r[c];
              kept_nxt[c] = kept_r[c] && premise;
            end else begin
              wait_nxt[c] = '0;
              interval = (i_scan_interval > interval_prev_r) ? i_scan_interval : interval_prev_r;
              kept_nxt[c] = premise;
            end
            interval_nxt[c] = interval;
            waiting_nxt[c] = expired && !changed;

            gap = (interval - SCAN_INTERVAL_W'(3) > SCAN_INTERVAL_W'(BUSY_MAX + 1)) ?
                SCAN_INTERVAL_W'(BUSY_MAX + 1) : interval - SCAN_INTERVAL_W'(3);
            bound = (WAIT_W + 2)'(SCAN_OPS) * (WAIT_W + 2)'(interval) +
                (WAIT_W + 2)'(RELEASE_PIPE + BUSY_MAX - 1);
            lag_bound = (WAIT_W + 2)'(SCAN_OPS) * (WAIT_W + 2)'(interval) + (WAIT_W + 2)'(gap) +
                (WAIT_W + 2)'(RELEASE_PIPE - 2);
            late[c] = expired && !changed && kept_nxt[c] && ((WAIT_W + 2)'(wait_nxt[c]) > bound);
            lag[c] = expired && !changed && kept_nxt[c] && ((WAIT_W + 2)'(wait_nxt[c]) > lag_bound);
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        waiting_r <= '0;
      end else begin
        waiting_r <= waiting_nxt;
      end
      wait_r <= wait_nxt;
      interval_r <= interval_nxt;
      kept_r <= kept_nxt;
    end

    assign o_release_late = |late;
    assign o_release_lag  = |lag;
  end else begin : g_no_release
    // the per-way wait is kept at the formal size only
    assign o_release_late = 1'b0;
    assign o_release_lag  = 1'b0;
  end

endmodule
