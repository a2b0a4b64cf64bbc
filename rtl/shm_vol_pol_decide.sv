module shm_vol_pol_decide
  import shm_vol_pkg::*;
#(
    localparam int WAY_COUNT_W = $clog2(POL_WAYS + 1)
) (
    /* verilator lint_off UNUSEDSIGNAL */  // sketch fields of the item and command are unused
    input  item_t                            i_item,
    input  sw_cmd_t                          i_sw_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pol_row_t                         i_carried_row,
    input  pol_row_t                         i_forward_row,
    input  logic                             i_forward,
    input  costs_t                           i_costs,
    input  logic         [ HOLD_MS_BITS-1:0] i_hold_ms,
    input  logic         [    PROFILE_W-1:0] i_detect_profile,
    input  logic         [  PSALT_GEN_W-1:0] i_psalt_gen,
    input  logic                             i_cross,
    output logic                             o_listed,
    output pol_outcome_e                     o_outcome,
    output logic                             o_exceed,
    output logic         [    PROFILE_W-1:0] o_profile,
    output logic                             o_write,
    output pol_row_t                         o_row,
    output record_t      [RECS_PER_ITEM-1:0] o_rec,
    output logic         [RECS_PER_ITEM-1:0] o_rec_valid,
    output logic         [RECS_PER_ITEM-1:0] o_rec_estimate,
    output logic                             o_sw_done,
    output pol_resp_t                        o_sw_resp,
    output logic                             o_store,
    output logic                             o_occupancy_inc,
    output logic         [  WAY_COUNT_W-1:0] o_occupancy_dec,
    output logic                             o_refuse,
    output logic                             o_bucket_write
);

  localparam int REC_SET_W = 8;
  localparam int CANDIDATES = POL_WAYS + 1;
  localparam int TAIL = POL_WAYS;
  localparam int SLOT_W = $clog2(CANDIDATES + 1);
  localparam int REC_IDX_W = $clog2(RECS_PER_ITEM);

  typedef logic [POL_WAYS-1:0] way_mask_t;
  typedef pol_entry_t [POL_WAYS-1:0] ways_t;

  function automatic way_mask_t lowest_way(way_mask_t mask);
    return mask & (~mask + way_mask_t'(1));
  endfunction

  function automatic logic [POL_WAY_W-1:0] way_index(way_mask_t onehot);
    logic [POL_WAY_W-1:0] index;
    index = '0;
    for (int w = 0; w < POL_WAYS; w++) begin
      if (onehot[w]) begin
        index |= POL_WAY_W'(w);
      end
    end
    return index;
  endfunction

  function automatic logic [WAY_COUNT_W-1:0] way_count(way_mask_t mask);
    logic [WAY_COUNT_W-1:0] count;
    count = '0;
    for (int w = 0; w < POL_WAYS; w++) begin
      count += WAY_COUNT_W'(mask[w]);
    end
    return count;
  endfunction

  function automatic pol_entry_t way_entry(ways_t ways, way_mask_t onehot);
    pol_entry_t entry;
    entry = '0;
    for (int w = 0; w < POL_WAYS; w++) begin
      if (onehot[w]) begin
        entry |= ways[w];
      end
    end
    return entry;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // profile bits above the profile count are never set
  function automatic cost_t profile_cost(costs_t costs, logic [PROFILE_W-1:0] profile);
    return costs[PROFILE_SEL_W'(profile)];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // item class
  logic is_hdr;
  logic is_sw_insert;
  logic is_sw_delete;
  logic is_sw_read;
  logic is_scan;
  logic is_init;

  assign is_hdr = i_item.valid && (i_item.ctx.kind == ITEM_HDR);
  assign is_sw_insert = i_item.valid && (i_item.ctx.kind == ITEM_SW) &&
      (i_sw_cmd.op == OP_POL_INSERT);
  assign is_sw_delete = i_item.valid && (i_item.ctx.kind == ITEM_SW) &&
      (i_sw_cmd.op == OP_POL_DELETE);
  assign is_sw_read = i_item.valid && (i_item.ctx.kind == ITEM_SW) && (i_sw_cmd.op == OP_POL_READ);
  assign is_scan = i_item.valid && (i_item.ctx.kind == ITEM_SCAN) && i_item.ctx.scan_pol;
  assign is_init = i_item.valid && (i_item.ctx.kind == ITEM_INIT) &&
      ({1'b0, i_item.ctx.maint_index} < (CMS_IDX_W + 1)'(POL_SETS));

  logic [MS_BITS-1:0] ms;
  logic [  TAT_W-1:0] now72;

  assign ms = i_item.ctx.ms;
  assign now72 = {i_item.ctx.now, TAT_FRAC'(0)};

  // way flags on both rows
  // the key and expiry compares run on the carried and the forwarded row side by side, and only
  // the flags are selected, to keep them out of the loop through the s9 row register.
  way_mask_t carried_valid;
  way_mask_t carried_key;
  way_mask_t carried_live;
  way_mask_t forward_valid;
  way_mask_t forward_key;
  way_mask_t forward_live;
  way_mask_t way_valid;
  way_mask_t way_key;
  way_mask_t way_live;
  pol_row_t  row;

  always_comb begin
    for (int w = 0; w < POL_WAYS; w++) begin
      carried_valid[w] = i_carried_row.way[w].valid;
      carried_key[w]   = i_carried_row.way[w].key == i_item.key;
      carried_live[w]  = entry_live(i_carried_row.way[w], ms);
      forward_valid[w] = i_forward_row.way[w].valid;
      forward_key[w]   = i_forward_row.way[w].key == i_item.key;
      forward_live[w]  = entry_live(i_forward_row.way[w], ms);
    end
  end

  assign way_valid = i_forward ? forward_valid : carried_valid;
  assign way_key = i_forward ? forward_key : carried_key;
  assign way_live = i_forward ? forward_live : carried_live;
  assign row = i_forward ? i_forward_row : i_carried_row;

  // way classes
  way_mask_t key_ways;
  way_mask_t hit_ways;
  way_mask_t key_expired_ways;
  way_mask_t free_ways;
  way_mask_t expired_ways;
  logic key_found;
  logic key_live;
  logic key_expired;
  logic any_free;
  logic any_expired;

  assign key_ways = way_valid & way_key;
  assign hit_ways = key_ways & way_live;
  assign key_expired_ways = key_ways & ~way_live;
  assign free_ways = ~way_valid;
  assign expired_ways = way_valid & ~way_live;
  assign key_found = |key_ways;
  assign key_live = |hit_ways;
  assign key_expired = |key_expired_ways;
  assign any_free = |free_ways;
  assign any_expired = |expired_ways;

  // bucket check of a listed header
  /* verilator lint_off UNUSEDSIGNAL */  // the valid bit and key of the hit entry are known
  pol_entry_t hit;
  /* verilator lint_on UNUSEDSIGNAL */
  cost_t hit_cost;
  logic tat_ahead;
  logic within_limit;
  logic [TAT_W-1:0] tat_sum;
  logic conform;
  logic [TAT_W-1:0] hit_tat;
  logic [MS_BITS-1:0] remaining;
  logic refresh;
  logic [MS_BITS-1:0] hold_expiry;

  assign hit = way_entry(row.way, hit_ways);
  assign hit_cost = profile_cost(i_costs, hit.profile);
  assign tat_ahead = hit.tat >= now72;
  assign within_limit = hit.tat <= hit_cost.limit;
  assign tat_sum = hit.tat + TAT_W'(hit_cost.cost);
  assign conform = hit_cost.fits && (!tat_ahead || within_limit);
  assign hit_tat = tat_ahead ? tat_sum : hit_cost.now_plus_cost;

  assign remaining = hit.expiry - ms;
  assign refresh = !hit.is_static && ({remaining, 1'b0} < {1'b0, i_hold_ms});
  assign hold_expiry = ms + i_hold_ms;

  pol_row_t hit_row;

  always_comb begin
    hit_row = row;
    for (int w = 0; w < POL_WAYS; w++) begin
      if (hit_ways[w]) begin
        if (conform) begin
          hit_row.way[w].tat = hit_tat;
        end else if (refresh) begin
          hit_row.way[w].expiry = hold_expiry;
        end
      end
    end
  end

  // insert target
  logic gen_current;
  logic space;
  logic can_store;
  way_mask_t target_way;
  logic target_release;
  logic ovf_new;

  assign gen_current = i_item.ctx.psalt_gen == i_psalt_gen;
  assign space = key_expired || any_free || any_expired;
  assign can_store = gen_current && space;

  always_comb begin
    if (key_expired) begin
      target_way = lowest_way(key_expired_ways);
    end else if (any_free) begin
      target_way = lowest_way(free_ways);
    end else begin
      target_way = lowest_way(expired_ways);
    end
  end

  assign target_release = key_expired || !any_free;
  assign ovf_new = !(row.ovf.valid && (row.ovf.stamp == i_item.ctx.epoch));

  // new entry
  logic [HOLD_MS_BITS-1:0] sw_hold;
  /* verilator lint_off UNUSEDSIGNAL */  // a new entry starts at now, so its limit is not needed
  cost_t detect_cost;
  /* verilator lint_on UNUSEDSIGNAL */
  logic detect_fits;
  logic [TAT_W-1:0] detect_tat;
  pol_entry_t entry_new;

  assign sw_hold = (i_sw_cmd.hold_ms != '0) ? i_sw_cmd.hold_ms : i_hold_ms;
  assign detect_cost = profile_cost(i_costs, i_detect_profile);
  assign detect_fits = detect_cost.fits;
  assign detect_tat = detect_cost.fits ? detect_cost.now_plus_cost : now72;

  always_comb begin
    entry_new = '0;
    entry_new.valid = 1'b1;
    entry_new.key = i_item.key;
    if (is_hdr) begin
      entry_new.profile = i_detect_profile;
      entry_new.expiry = hold_expiry;
      entry_new.tat = detect_tat;
    end else begin
      entry_new.is_static = i_sw_cmd.is_static;
      entry_new.profile = i_sw_cmd.profile;
      entry_new.expiry = ms + sw_hold;
      entry_new.tat = now72;
    end
  end

  // rows by decision
  pol_row_t insert_row;
  pol_row_t refused_row;
  pol_row_t update_row;
  pol_row_t clear_row;
  way_mask_t clear_ways;
  logic ovf_retire;

  assign clear_ways = (is_sw_delete ? key_ways : '0) | (is_scan ? expired_ways : '0);
  assign ovf_retire = row.ovf.valid &&
      ((i_item.ctx.epoch - row.ovf.stamp) >= STAMP_BITS'(STAMP_AGE_LIMIT));

  always_comb begin
    insert_row = row;
    refused_row = row;
    update_row = row;
    clear_row = row;
    refused_row.ovf.valid = 1'b1;
    refused_row.ovf.stamp = i_item.ctx.epoch;
    if (is_scan && ovf_retire) begin
      clear_row.ovf = '0;
    end
    for (int w = 0; w < POL_WAYS; w++) begin
      if (target_way[w]) begin
        insert_row.way[w] = entry_new;
      end
      if (hit_ways[w]) begin
        update_row.way[w].is_static = entry_new.is_static;
        update_row.way[w].profile = entry_new.profile;
        update_row.way[w].expiry = entry_new.expiry;
      end
      if (clear_ways[w]) begin
        clear_row.way[w] = '0;
      end
    end
  end

  // decision
  // every flag below is formed for the crossing and the quiet case first, so the late cross input
  // of the sketch only drives the last select
  logic hdr_store;
  logic hdr_ovf;
  logic hdr_write_quiet;
  logic hdr_write_cross;
  logic sw_store;
  logic insert_ok;
  logic clear_write;

  assign hdr_store = is_hdr && !key_live && i_cross && can_store;
  assign hdr_ovf = is_hdr && !key_live && i_cross && !can_store && (!gen_current || ovf_new);
  assign hdr_write_quiet = key_live && (conform || refresh);
  assign hdr_write_cross = can_store || (gen_current && ovf_new);
  assign sw_store = is_sw_insert && !key_live && can_store;
  assign insert_ok = hdr_store || sw_store;
  assign clear_write = (|clear_ways) || (is_scan && ovf_retire);

  always_comb begin
    o_row   = row;
    o_write = 1'b0;
    if (is_init) begin
      o_row   = '0;
      o_write = 1'b1;
    end else if (is_hdr) begin
      if (key_live) begin
        o_row = hit_row;
      end else if (can_store) begin
        o_row = insert_row;
      end else begin
        o_row = refused_row;
      end
      o_write = key_live ? hdr_write_quiet : (i_cross && hdr_write_cross);
    end else if (is_sw_insert) begin
      o_row   = key_live ? update_row : insert_row;
      o_write = key_live || can_store;
    end else begin
      o_row   = clear_row;
      o_write = clear_write;
    end
  end

  // header outcome
  always_comb begin
    o_outcome = POL_NONE;
    if (is_hdr) begin
      if (key_live) begin
        o_outcome = conform ? POL_CONFORM : POL_EXCEED;
      end else if (!i_cross) begin
        o_outcome = POL_NOT_LISTED;
      end else if (can_store) begin
        o_outcome = POL_DETECTED;
      end else begin
        o_outcome = POL_REFUSED;
      end
    end
  end

  assign o_listed  = is_hdr && key_live;
  assign o_exceed  = is_hdr && (key_live ? !conform : (i_cross && can_store && !detect_fits));
  assign o_profile = key_live ? hit.profile : i_detect_profile;

  // releases
  way_mask_t release_ways;
  logic [3:0] release_cause;

  assign release_ways = clear_ways | ((insert_ok && target_release) ? target_way : '0);

  always_comb begin
    if (is_scan) begin
      release_cause = CAUSE_REL_EXPIRY;
    end else if (is_sw_delete) begin
      release_cause = CAUSE_REL_DELETE;
    end else if (key_expired) begin
      release_cause = CAUSE_REL_REUSE;
    end else begin
      release_cause = CAUSE_REL_REPLACE;
    end
  end

  // records
  record_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;
  logic [SLOT_W-1:0] slot;

  always_comb begin
    for (int w = 0; w < POL_WAYS; w++) begin
      candidate[w] = '0;
      candidate[w].kind = REC_RELEASE;
      candidate[w].cause = release_cause;
      candidate[w].way = POL_WAY_W'(w);
      candidate[w].set = REC_SET_W'(i_item.hash.pol_set);
      candidate[w].key = row.way[w].key;
      candidate[w].profile = row.way[w].profile;
      candidate[w].is_static = row.way[w].is_static;
      candidate[w].value = row.way[w].expiry;
      candidate_valid[w] = release_ways[w];
    end

    candidate[TAIL] = '0;
    candidate[TAIL].set = REC_SET_W'(i_item.hash.pol_set);
    candidate[TAIL].key = i_item.key;
    if (insert_ok) begin
      candidate[TAIL].kind = REC_INSERT;
      candidate[TAIL].cause = is_hdr ? CAUSE_INS_DETECTED : CAUSE_INS_SOFTWARE;
      candidate[TAIL].way = way_index(target_way);
      candidate[TAIL].profile = entry_new.profile;
      candidate[TAIL].is_static = entry_new.is_static;
    end else begin
      candidate[TAIL].kind = REC_OVERFLOW;
      candidate[TAIL].cause = gen_current ? CAUSE_OVF_FULL : CAUSE_OVF_STALE;
      candidate[TAIL].profile = i_detect_profile;
    end
    candidate_valid[TAIL] = insert_ok || hdr_ovf;
  end

  // pack from slot 0 in record order
  always_comb begin
    o_rec = '0;
    o_rec_valid = '0;
    o_rec_estimate = '0;
    slot = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (candidate_valid[c] && (slot < SLOT_W'(RECS_PER_ITEM))) begin
        o_rec[slot[REC_IDX_W-1:0]] = candidate[c];
        o_rec_valid[slot[REC_IDX_W-1:0]] = 1'b1;
        o_rec_estimate[slot[REC_IDX_W-1:0]] = (c == TAIL) && is_hdr;
      end
      slot += SLOT_W'(candidate_valid[c]);
    end
  end

  // software result
  /* verilator lint_off UNUSEDSIGNAL */  // the valid bit and key of the found entry are known
  pol_entry_t found;
  /* verilator lint_on UNUSEDSIGNAL */

  assign found = way_entry(row.way, lowest_way(key_ways));
  assign o_sw_done = is_sw_insert || is_sw_delete || is_sw_read;

  always_comb begin
    o_sw_resp = '0;
    o_sw_resp.set = REC_SET_W'(i_item.hash.pol_set);
    if (is_sw_insert) begin
      if (key_live) begin
        o_sw_resp.result = RES_UPDATED;
        o_sw_resp.way = way_index(hit_ways);
        o_sw_resp.valid = 1'b1;
        o_sw_resp.is_static = entry_new.is_static;
        o_sw_resp.profile = entry_new.profile;
        o_sw_resp.expiry = entry_new.expiry;
        o_sw_resp.tat = hit.tat;
      end else if (can_store) begin
        o_sw_resp.result = RES_OK;
        o_sw_resp.way = way_index(target_way);
        o_sw_resp.valid = 1'b1;
        o_sw_resp.is_static = entry_new.is_static;
        o_sw_resp.profile = entry_new.profile;
        o_sw_resp.expiry = entry_new.expiry;
        o_sw_resp.tat = entry_new.tat;
      end else begin
        o_sw_resp.result = gen_current ? RES_FULL : RES_STALE;
      end
    end else if (key_found) begin
      o_sw_resp.result = RES_OK;
      o_sw_resp.way = way_index(lowest_way(key_ways));
      o_sw_resp.valid = 1'b1;
      o_sw_resp.is_static = found.is_static;
      o_sw_resp.profile = found.profile;
      o_sw_resp.expiry = found.expiry;
      o_sw_resp.tat = found.tat;
    end else begin
      o_sw_resp.result = RES_NOT_FOUND;
    end
  end

  // occupancy and activity
  assign o_store = insert_ok;
  assign o_occupancy_inc = insert_ok && !key_expired && any_free;
  assign o_occupancy_dec = way_count(clear_ways);
  assign o_refuse = (is_hdr && !key_live && i_cross && !can_store) ||
      (is_sw_insert && !key_live && gen_current && !space);
  assign o_bucket_write = insert_ok || (is_hdr && key_live && conform);

`ifndef SYNTHESIS
  always_comb begin
    assert (!o_write || i_item.valid)
    else $error("row write without an item");
    assert (!o_bucket_write || o_write)
    else $error("bucket write without the row write");
    assert (!o_store || $onehot(target_way))
    else $error("insert without exactly one target way");
    assert (!(o_store && o_refuse))
    else $error("insert both stored and refused");
    assert ((o_outcome != POL_NONE) == is_hdr)
    else $error("outcome and item kind disagree");
    assert (!o_sw_done || (i_item.valid && (i_item.ctx.kind == ITEM_SW)))
    else $error("software result from another item");
  end
`endif

endmodule
