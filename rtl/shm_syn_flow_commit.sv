module shm_syn_flow_commit
  import shm_syn_pkg::*;
(
    input  logic                                      i_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // slot, bank, grace and sequence number are not used
    input  item_ctx_t                                 i_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input  item_info_t                                i_info,
    input  logic       [    SUBTABLES-1:0]            i_reads,
    input  logic       [    SUBTABLES-1:0][SET_W-1:0] i_set,
    input  logic       [    SUBTABLES-1:0][ FP_W-1:0] i_fp,
    input  logic                                      i_cookie_ok,
    input  logic       [             31:0]            i_syn_cookie,
    input  logic       [      MS_BITS-1:0]            i_expiry_handshake,
    input  logic       [      MS_BITS-1:0]            i_expiry_idle,
    input  logic       [      MS_BITS-1:0]            i_expiry_close,
    input  flow_row_t  [    SUBTABLES-1:0]            i_row,
    input  logic       [    SUBTABLES-1:0][ WAYS-1:0] i_match,
    input  logic       [    SUBTABLES-1:0][ WAYS-1:0] i_live,
    input  logic       [    SUBTABLES-1:0][ WAYS-1:0] i_refresh,
    input  logic       [             31:0]            i_offset,
    input  logic       [             31:0]            i_reset_value,
    input  logic                                      i_cookie_same,
    input  logic       [    SUBTABLES-1:0]            i_forward,
    input  flow_row_t  [    SUBTABLES-1:0]            i_fwd_row,
    input  logic       [    SUBTABLES-1:0][ WAYS-1:0] i_fwd_own,
    input  logic       [    SUBTABLES-1:0][ WAYS-1:0] i_fwd_fresh,
    input  logic       [    SUBTABLES-1:0]            i_fwd_fp_equal,
    input  logic                                      i_fwd_live_handshake,
    input  logic                                      i_fwd_live_idle,
    input  logic                                      i_fwd_live_close,
    input  logic                                      i_fwd_refresh_idle,
    input  logic                                      i_fwd_refresh_close,
    input  logic       [             31:0]            i_fwd_offset,
    input  logic       [             31:0]            i_fwd_reset_value,
    input  logic                                      i_fwd_cookie_same,
    input  logic                                      i_overflow_seen,
    output decision_t                                 o_decision,
    output logic       [    SUBTABLES-1:0]            o_write,
    output flow_row_t  [    SUBTABLES-1:0]            o_row,
    output logic       [    SUBTABLES-1:0][ WAYS-1:0] o_own,
    output logic       [    SUBTABLES-1:0][ WAYS-1:0] o_fresh,
    output record_t    [RECS_PER_ITEM-1:0]            o_rec,
    output logic       [RECS_PER_ITEM-1:0]            o_rec_valid,
    output logic       [RECS_PER_ITEM-1:0]            o_rec_tuple,
    output logic                                      o_sw_done,
    output sw_resp_t                                  o_sw_resp,
    output logic                                      o_refused,
    output logic                                      o_overflow,
    output logic                                      o_occupancy_inc,
    output logic       [          WAY_W:0]            o_occupancy_dec
);

  localparam int CELLS = SUBTABLES * WAYS;
  localparam int CELL_W = $clog2(CELLS);
  localparam int WAY_COUNT_W = WAY_W + 1;
  localparam int REC_SET_W = 16;
  localparam int CANDIDATES = WAYS + 2;
  localparam int RELEASE = WAYS;
  localparam int TAIL = WAYS + 1;
  localparam int SLOT_W = $clog2(CANDIDATES + 1);
  localparam int REC_IDX_W = $clog2(RECS_PER_ITEM);

  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [SUBTABLES-1:0][WAYS-1:0] cell_mask_t;
  typedef logic [WAY_COUNT_W-1:0] way_count_t;

  function automatic way_mask_t lowest_way(way_mask_t mask);
    return mask & (~mask + way_mask_t'(1));
  endfunction

  function automatic way_count_t way_count(way_mask_t mask);
    way_count_t count;
    count = '0;
    for (int w = 0; w < WAYS; w++) begin
      count += way_count_t'(mask[w]);
    end
    return count;
  endfunction

  function automatic logic [CELL_W-1:0] cell_index(cell_mask_t onehot);
    logic [CELL_W-1:0] index;
    index = '0;
    for (int c = 0; c < CELLS; c++) begin
      if (onehot[c/WAYS][c%WAYS]) begin
        index |= CELL_W'(c);
      end
    end
    return index;
  endfunction

  function automatic flow_entry_t cell_entry(flow_row_t [SUBTABLES-1:0] rows, cell_mask_t onehot);
    flow_entry_t entry;
    entry = '0;
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (onehot[t][w]) begin
          entry |= rows[t][w];
        end
      end
    end
    return entry;
  endfunction

  function automatic logic [REC_SET_W-1:0] cell_set(logic [SUBTABLES-1:0][SET_W-1:0] sets,
                                                    cell_mask_t onehot);
    logic [REC_SET_W-1:0] set;
    set = '0;
    for (int t = 0; t < SUBTABLES; t++) begin
      if (|onehot[t]) begin
        set |= REC_SET_W'(sets[t]);
      end
    end
    return set;
  endfunction

  function automatic logic [3:0] scan_cause(phase_e phase, logic clear);
    if (clear) begin
      return CAUSE_REL_CLEAR;
    end
    case (phase)
      PHASE_OPENING: return CAUSE_REL_HANDSHAKE;
      PHASE_OPEN: return CAUSE_REL_IDLE;
      default: return CAUSE_REL_CLOSED;
    endcase
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the record state holds the flags and phase only
  function automatic rec_state_t entry_state(flow_entry_t entry, logic ipv4);
    rec_state_t state;
    state.reserved = 1'b0;
    state.ipv4 = ipv4;
    state.learned = entry.learned;
    state.fin_out = entry.fin_out;
    state.fin_in = entry.fin_in;
    state.valid = entry.valid;
    state.phase = entry.phase;
    return state;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // item class
  logic is_hdr;
  logic is_sw;
  logic is_sw_insert;
  logic is_sw_delete;
  logic is_sw_read;
  logic is_scan;
  logic is_init;
  logic [SUB_W-1:0] scan_subtable;

  assign is_hdr = i_valid && (i_ctx.kind == ITEM_HDR);
  assign is_sw = i_valid && (i_ctx.kind == ITEM_SW);
  assign is_sw_insert = is_sw && (i_info.sw_op == OP_INSERT);
  assign is_sw_delete = is_sw && (i_info.sw_op == OP_DELETE);
  assign is_sw_read = is_sw && (i_info.sw_op == OP_READ);
  assign is_scan = i_valid && (i_ctx.kind == ITEM_SCAN);
  assign is_init = i_valid && (i_ctx.kind == ITEM_INIT);
  assign scan_subtable = i_ctx.maint_pos[SCAN_POS_W-1-:SUB_W];

  // exact rows
  // a way written by the item one ahead either keeps its figures, is cleared, or holds that
  // item's own flow, whose match and expiry figures were prepared against this item at s19
  flow_row_t [SUBTABLES-1:0] row;
  cell_mask_t valid;
  cell_mask_t match;
  cell_mask_t live;
  cell_mask_t refresh;
  cell_mask_t from_ahead;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      row[t] = i_forward[t] ? i_fwd_row[t] : i_row[t];
      for (int w = 0; w < WAYS; w++) begin
        valid[t][w] = i_reads[t] && row[t][w].valid;
        from_ahead[t][w] = i_forward[t] && i_fwd_own[t][w];
        match[t][w] = valid[t][w] && (from_ahead[t][w] ? i_fwd_fp_equal[t] : i_match[t][w]);
        live[t][w] = valid[t][w] && i_live[t][w];
        refresh[t][w] = i_refresh[t][w];
        if (i_forward[t] && i_fwd_fresh[t][w]) begin
          case (row[t][w].phase)
            PHASE_OPENING: begin
              live[t][w] = valid[t][w] && i_fwd_live_handshake;
              refresh[t][w] = 1'b0;
            end
            PHASE_OPEN: begin
              live[t][w] = valid[t][w] && i_fwd_live_idle;
              refresh[t][w] = i_fwd_refresh_idle;
            end
            default: begin
              live[t][w] = valid[t][w] && i_fwd_live_close;
              refresh[t][w] = i_fwd_refresh_close;
            end
          endcase
        end
      end
    end
  end

  // way classes
  cell_mask_t hit_ways;
  cell_mask_t own_expired_ways;
  cell_mask_t free_ways;
  cell_mask_t expired_ways;
  logic hit;
  logic hit_ahead;
  logic own_expired;
  flow_entry_t hit_entry;
  logic hit_refresh;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        hit_ways[t][w] = match[t][w] && live[t][w];
        own_expired_ways[t][w] = match[t][w] && !live[t][w];
        free_ways[t][w] = i_reads[t] && !valid[t][w];
        expired_ways[t][w] = valid[t][w] && !live[t][w];
      end
    end
  end

  assign hit = |hit_ways;
  assign hit_ahead = |(hit_ways & from_ahead);
  assign own_expired = |own_expired_ways;
  assign hit_entry = cell_entry(row, hit_ways);
  assign hit_refresh = |(hit_ways & refresh);

  // insert choice
  way_count_t [SUBTABLES-1:0] available;
  logic [SUB_W-1:0] best;
  way_count_t best_count;
  logic full;
  way_mask_t best_free;
  way_mask_t best_expired;
  way_mask_t best_way;
  cell_mask_t choice_ways;
  cell_mask_t insert_ways;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      available[t] = way_count(free_ways[t] | expired_ways[t]);
    end
    best = '0;
    best_count = available[0];
    for (int t = 1; t < SUBTABLES; t++) begin
      if (available[t] > best_count) begin
        best = SUB_W'(t);
        best_count = available[t];
      end
    end
  end

  assign full = best_count == '0;
  assign best_free = free_ways[best];
  assign best_expired = expired_ways[best];
  assign best_way = (|best_free) ? lowest_way(best_free) : lowest_way(best_expired);

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      choice_ways[t] = (best == SUB_W'(t)) ? best_way : '0;
    end
  end

  assign insert_ways = own_expired ? own_expired_ways : choice_ways;

  // state table
  logic update;
  logic release_hit;
  logic [3:0] release_cause;
  logic reuse;
  logic insert;
  logic refused;
  logic [3:0] insert_cause;
  flow_entry_t entry_nxt;
  logic fresh;

  shm_syn_decide u_decide (
      .i_hdr             (is_hdr),
      .i_sw              (is_sw),
      .i_info            (i_info),
      .i_cookie_ok       (i_cookie_ok),
      .i_syn_cookie      (i_syn_cookie),
      .i_hit             (hit),
      .i_entry           (hit_entry),
      .i_refresh         (hit_refresh),
      .i_full            (full),
      .i_offset          (hit_ahead ? i_fwd_offset : i_offset),
      .i_reset_value     (hit_ahead ? i_fwd_reset_value : i_reset_value),
      .i_cookie_same     (hit_ahead ? i_fwd_cookie_same : i_cookie_same),
      .i_expiry_handshake(i_expiry_handshake),
      .i_expiry_idle     (i_expiry_idle),
      .i_expiry_close    (i_expiry_close),
      .o_decision        (o_decision),
      .o_update          (update),
      .o_release         (release_hit),
      .o_release_cause   (release_cause),
      .o_reuse           (reuse),
      .o_insert          (insert),
      .o_refused         (refused),
      .o_insert_cause    (insert_cause),
      .o_entry           (entry_nxt),
      .o_fresh           (fresh)
  );

  // ways changed
  cell_mask_t target_ways;
  cell_mask_t scan_ways;
  cell_mask_t clear_ways;
  logic replace;
  logic [3:0] replace_cause;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        scan_ways[t][w] = is_scan && (scan_subtable == SUB_W'(t)) && valid[t][w] &&
            (i_ctx.clear || !live[t][w]);
      end
    end
  end

  assign target_ways = (update || reuse) ? hit_ways : (insert ? insert_ways : '0);
  assign clear_ways = (release_hit ? hit_ways : '0) | scan_ways;

  // the way taken by an insert may hold an expired entry, of the flow itself or of another one
  assign replace = reuse || (insert && (|(insert_ways & valid)));
  assign replace_cause = (reuse || own_expired) ? CAUSE_REL_REUSE : CAUSE_REL_REPLACE;

  // new rows
  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      o_row[t] = row[t];
      for (int w = 0; w < WAYS; w++) begin
        if (target_ways[t][w]) begin
          o_row[t][w] = entry_nxt;
          o_row[t][w].fp = i_fp[t];
        end
        if (clear_ways[t][w]) begin
          o_row[t][w] = '0;
        end
      end
      if (is_init) begin
        o_row[t] = '0;
      end
      o_write[t] = is_init || (|target_ways[t]) || (|clear_ways[t]);
    end
  end

  assign o_own   = target_ways;
  assign o_fresh = fresh ? target_ways : '0;

  // records
  logic [CELL_W-1:0] target_cell;
  logic [CELL_W-1:0] release_cell;
  cell_mask_t release_ways;
  flow_entry_t released;
  flow_entry_t inserted;
  logic [SUB_W-1:0] target_subtable;
  logic [WAY_W-1:0] target_way;

  assign release_ways = replace ? target_ways : (release_hit ? hit_ways : '0);
  assign release_cell = cell_index(release_ways);
  assign released = cell_entry(row, release_ways);
  assign target_cell = cell_index(target_ways);
  assign target_subtable = SUB_W'(target_cell / CELL_W'(WAYS));
  assign target_way = WAY_W'(target_cell % CELL_W'(WAYS));

  always_comb begin
    inserted = entry_nxt;
    inserted.fp = i_fp[target_subtable];
  end

  record_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;
  logic [CANDIDATES-1:0] candidate_tuple;
  logic [SLOT_W-1:0] slot;
  logic overflow;

  assign overflow = refused && !i_overflow_seen;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      candidate[w] = '0;
      candidate[w].kind = REC_RELEASE;
      candidate[w].cause = scan_cause(row[scan_subtable][w].phase, i_ctx.clear);
      candidate[w].subtable = 4'(scan_subtable);
      candidate[w].way = 4'(w);
      candidate[w].set = REC_SET_W'(i_set[scan_subtable]);
      candidate[w].state = entry_state(row[scan_subtable][w], 1'b0);
      candidate[w].ms = i_ctx.ms;
      candidate[w].fp = 64'(row[scan_subtable][w].fp);
      candidate[w].value = row[scan_subtable][w].value;
      candidate[w].expiry = row[scan_subtable][w].expiry;
      candidate_valid[w] = scan_ways[scan_subtable][w];
      candidate_tuple[w] = 1'b0;
    end

    candidate[RELEASE] = '0;
    candidate[RELEASE].kind = REC_RELEASE;
    candidate[RELEASE].cause = replace ? replace_cause : release_cause;
    candidate[RELEASE].subtable = 4'(release_cell / CELL_W'(WAYS));
    candidate[RELEASE].way = 4'(release_cell % CELL_W'(WAYS));
    candidate[RELEASE].set = cell_set(i_set, release_ways);
    candidate[RELEASE].state = entry_state(released, 1'b0);
    candidate[RELEASE].ms = i_ctx.ms;
    candidate[RELEASE].fp = 64'(released.fp);
    candidate[RELEASE].value = released.value;
    candidate[RELEASE].expiry = released.expiry;
    candidate_valid[RELEASE] = replace || release_hit;
    candidate_tuple[RELEASE] = 1'b0;

    candidate[TAIL] = '0;
    candidate[TAIL].ms = i_ctx.ms;
    if (insert || reuse) begin
      candidate[TAIL].kind = REC_INSERT;
      candidate[TAIL].cause = insert_cause;
      candidate[TAIL].subtable = 4'(target_subtable);
      candidate[TAIL].way = 4'(target_way);
      candidate[TAIL].set = REC_SET_W'(i_set[target_subtable]);
      candidate[TAIL].state = entry_state(inserted, i_info.ipv4);
      candidate[TAIL].fp = 64'(inserted.fp);
      candidate[TAIL].value = inserted.value;
      candidate[TAIL].expiry = inserted.expiry;
    end else begin
      candidate[TAIL].kind = REC_OVERFLOW;
      candidate[TAIL].cause = CAUSE_OVF_FULL;
      candidate[TAIL].state.ipv4 = i_info.ipv4;
      candidate[TAIL].value = entry_nxt.value;
    end
    candidate_valid[TAIL] = insert || reuse || overflow;
    candidate_tuple[TAIL] = 1'b1;
  end

  // pack from slot 0 in record order
  always_comb begin
    o_rec = '0;
    o_rec_valid = '0;
    o_rec_tuple = '0;
    slot = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (candidate_valid[c] && (slot < SLOT_W'(RECS_PER_ITEM))) begin
        o_rec[slot[REC_IDX_W-1:0]] = candidate[c];
        o_rec_valid[slot[REC_IDX_W-1:0]] = 1'b1;
        o_rec_tuple[slot[REC_IDX_W-1:0]] = candidate_tuple[c];
      end
      slot += SLOT_W'(candidate_valid[c]);
    end
  end

  assign o_overflow = overflow;
  assign o_refused  = refused;

  // software result
  logic [CELL_W-1:0] hit_cell;
  logic [ SUB_W-1:0] hit_subtable;

  assign hit_cell = cell_index(hit_ways);
  assign hit_subtable = SUB_W'(hit_cell / CELL_W'(WAYS));
  assign o_sw_done = is_sw_insert || is_sw_delete || is_sw_read;

  always_comb begin
    o_sw_resp = '0;
    o_sw_resp.result = RES_NOT_FOUND;
    if (is_sw_insert && refused) begin
      o_sw_resp.result = RES_FULL;
    end else if (is_sw_insert) begin
      o_sw_resp.result = hit ? RES_UPDATED : RES_OK;
      o_sw_resp.subtable = target_subtable;
      o_sw_resp.way = target_way;
      o_sw_resp.set = i_set[target_subtable];
      o_sw_resp.entry = inserted;
    end else if (hit) begin
      o_sw_resp.result = RES_OK;
      o_sw_resp.subtable = hit_subtable;
      o_sw_resp.way = WAY_W'(hit_cell % CELL_W'(WAYS));
      o_sw_resp.set = i_set[hit_subtable];
      o_sw_resp.entry = hit_entry;
    end
  end

  // occupancy
  way_count_t cleared;

  assign cleared = is_scan ? way_count(scan_ways[scan_subtable]) : way_count_t'(release_hit);
  assign o_occupancy_inc = insert || reuse;
  assign o_occupancy_dec = cleared + way_count_t'(replace);


endmodule
