module shm_vol_pol_ref
  import shm_vol_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // item at s8 and what it reads
    /* verilator lint_off UNUSEDSIGNAL */  // the rules read some item and bank fields only
    input  item_t                            i_s8,
    input  cfg_bank_t                        i_bank,
    input  costs_t                           i_costs,
    input  sw_cmd_t                          i_sw_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  PSALT_GEN_W-1:0] i_psalt_gen,
    input  logic                             i_cross,
    input  pol_row_t                         i_row,
    // decision at s8
    input  logic                             i_write,
    input  pol_row_t                         i_row_out,
    input  pol_outcome_e                     i_outcome,
    input  logic                             i_exceed,
    input  logic         [    PROFILE_W-1:0] i_profile,
    // results at s9
    input  logic         [      COUNT_W-1:0] i_s9_estimate,
    input  record_t      [RECS_PER_ITEM-1:0] i_s9_rec,
    input  logic         [RECS_PER_ITEM-1:0] i_s9_rec_valid,
    input  logic                             i_s9_sw_done,
    input  pol_resp_t                        i_s9_sw_resp,
    // each rule holds in this cycle
    output logic                             o_bucket_ok,
    output logic                             o_insert_ok,
    output logic                             o_overflow_ok,
    output logic                             o_sw_ok,
    output logic                             o_scan_ok,
    output logic                             o_other_ok
);

  localparam int SUM_W = TAT_W + 2;
  localparam int REC_SET_W = 8;
  localparam int REC_COUNT_W = $clog2(RECS_PER_ITEM + 1);

  typedef logic [POL_WAYS-1:0] way_mask_t;

  /* verilator lint_off UNUSEDSIGNAL */  // the helpers read some entry fields only
  // an entry is live while its expiry is ahead of the item in signed 32-bit time
  function automatic logic is_live(pol_entry_t entry, logic [MS_BITS-1:0] ms);
    logic signed [MS_BITS-1:0] left;
    left = entry.expiry - ms;
    return entry.valid && (entry.is_static || (left > 0));
  endfunction

  function automatic logic [POL_WAY_W-1:0] first_way(way_mask_t mask);
    logic [POL_WAY_W-1:0] way;
    way = '0;
    for (int w = POL_WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        way = POL_WAY_W'(w);
      end
    end
    return way;
  endfunction

  // the contents of an empty way and of a cleared overflow stamp are not defined
  function automatic logic same_row(pol_row_t a, pol_row_t b);
    logic same;
    same = (a.ovf.valid == b.ovf.valid) && (!a.ovf.valid || (a.ovf.stamp == b.ovf.stamp));
    for (int w = 0; w < POL_WAYS; w++) begin
      same &= (a.way[w].valid == b.way[w].valid) && (!a.way[w].valid || (a.way[w] == b.way[w]));
    end
    return same;
  endfunction

  function automatic record_t release_record(pol_entry_t entry, logic [3:0] cause,
                                             logic [POL_WAY_W-1:0] way, logic [REC_SET_W-1:0] set);
    record_t rec;
    rec = '0;
    rec.kind = REC_RELEASE;
    rec.cause = cause;
    rec.way = way;
    rec.set = set;
    rec.key = entry.key;
    rec.profile = entry.profile;
    rec.is_static = entry.is_static;
    rec.value = entry.expiry;
    return rec;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // item class
  logic hdr;
  logic scan;
  logic init;
  logic sw_insert;
  logic sw_delete;
  logic sw_read;
  logic sw_pol;

  assign hdr = i_s8.valid && (i_s8.ctx.kind == ITEM_HDR);
  assign scan = i_s8.valid && (i_s8.ctx.kind == ITEM_SCAN) && i_s8.ctx.scan_pol;
  assign init = i_s8.valid && (i_s8.ctx.kind == ITEM_INIT) &&
      (32'(i_s8.ctx.maint_index) < 32'(POL_SETS));
  assign sw_insert = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) && (i_sw_cmd.op == OP_POL_INSERT);
  assign sw_delete = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) && (i_sw_cmd.op == OP_POL_DELETE);
  assign sw_read = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) && (i_sw_cmd.op == OP_POL_READ);
  assign sw_pol = sw_insert || sw_delete || sw_read;

  logic [MS_BITS-1:0] ms;
  logic [TAT_W-1:0] now;
  logic [REC_SET_W-1:0] set;

  assign ms  = i_s8.ctx.ms;
  assign now = {i_s8.ctx.now, TAT_FRAC'(0)};
  assign set = REC_SET_W'(i_s8.hash.pol_set);

  // ways of the row
  way_mask_t live;
  way_mask_t own;
  way_mask_t own_expired;
  way_mask_t empty;
  way_mask_t expired_auto;

  always_comb begin
    for (int w = 0; w < POL_WAYS; w++) begin
      live[w] = is_live(i_row.way[w], ms);
      own[w] = i_row.way[w].valid && (i_row.way[w].key == i_s8.key);
      own_expired[w] = own[w] && !live[w];
      empty[w] = !i_row.way[w].valid;
      expired_auto[w] = i_row.way[w].valid && !i_row.way[w].is_static && !live[w];
    end
  end

  logic listed;
  logic found;
  logic [POL_WAY_W-1:0] hit_way;
  logic [POL_WAY_W-1:0] found_way;
  /* verilator lint_off UNUSEDSIGNAL */  // the key and valid bit of the hit entry are known
  pol_entry_t hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  pol_entry_t found_entry;

  assign listed = |(own & live);
  assign found = |own;
  assign hit_way = first_way(own & live);
  assign found_way = first_way(own);
  assign hit_entry = i_row.way[hit_way];
  assign found_entry = i_row.way[found_way];

  // bucket of the entry's profile in the item's bank
  logic [COST_W-1:0] hit_cost;
  logic [SUM_W-1:0] hit_tolerance;
  logic [SUM_W-1:0] hit_start;
  logic conform;
  logic [TAT_W-1:0] conform_tat;
  logic [MS_BITS-1:0] hit_left;
  logic refresh;

  assign hit_cost = i_costs[PROFILE_SEL_W'(hit_entry.profile)].cost;
  assign hit_tolerance = SUM_W'({
    i_bank.profile[PROFILE_SEL_W'(hit_entry.profile)].tolerance_ns, TAT_FRAC'(0)
  });
  assign hit_start = SUM_W'((hit_entry.tat > now) ? hit_entry.tat : now);
  assign conform = (SUM_W'(hit_cost) <= hit_tolerance) &&
      (hit_start + SUM_W'(hit_cost) <= SUM_W'(now) + hit_tolerance);
  assign conform_tat = TAT_W'(hit_start + SUM_W'(hit_cost));
  assign hit_left = hit_entry.expiry - ms;
  assign refresh = !hit_entry.is_static && ({hit_left, 1'b0} < {1'b0, i_bank.hold_ms});

  // insert way, in the order own expired, empty, expired auto
  logic stale;
  logic room;
  logic [POL_WAY_W-1:0] target;
  logic [3:0] release_cause;
  logic release_old;

  assign stale = i_s8.ctx.psalt_gen != i_psalt_gen;
  assign room  = |(own_expired | empty | expired_auto);

  always_comb begin
    release_old = 1'b1;
    release_cause = CAUSE_REL_REPLACE;
    target = first_way(expired_auto);
    if (|own_expired) begin
      target = first_way(own_expired);
      release_cause = CAUSE_REL_REUSE;
    end else if (|empty) begin
      target = first_way(empty);
      release_old = 1'b0;
    end
  end

  // new entry
  logic [COST_W-1:0] detect_cost;
  logic detect_fits;
  logic [HOLD_MS_BITS-1:0] sw_hold;
  pol_entry_t new_entry;

  assign detect_cost = i_costs[PROFILE_SEL_W'(i_bank.detect_profile)].cost;
  assign detect_fits = SUM_W'(detect_cost) <=
      SUM_W'({i_bank.profile[PROFILE_SEL_W'(i_bank.detect_profile)].tolerance_ns, TAT_FRAC'(0)});
  assign sw_hold = (i_sw_cmd.hold_ms == '0) ? i_bank.hold_ms : i_sw_cmd.hold_ms;

  always_comb begin
    new_entry = '0;
    new_entry.valid = 1'b1;
    new_entry.key = i_s8.key;
    if (hdr) begin
      new_entry.profile = i_bank.detect_profile;
      new_entry.expiry = ms + i_bank.hold_ms;
      new_entry.tat = detect_fits ? now + TAT_W'(detect_cost) : now;
    end else begin
      new_entry.is_static = i_sw_cmd.is_static;
      new_entry.profile = i_sw_cmd.profile;
      new_entry.expiry = ms + sw_hold;
      new_entry.tat = now;
    end
  end

  // rule cases
  logic bucket_case;
  logic insert_case;
  logic overflow_case;
  logic scan_case;
  logic other_case;
  logic store;
  logic overflow_new;

  assign bucket_case = hdr && listed;
  assign insert_case = (hdr && !listed && i_cross && !stale && room) || sw_insert;
  assign overflow_case = hdr && !listed && i_cross && (stale || !room);
  assign scan_case = scan;
  assign other_case = !(hdr && (listed || i_cross)) && !sw_pol && !scan;
  assign store = !listed && !stale && room;
  assign overflow_new = !(i_row.ovf.valid && (i_row.ovf.stamp == i_s8.ctx.epoch));

  // reference decision
  logic write;
  pol_row_t row;
  pol_outcome_e outcome;
  logic exceed;
  logic profile_known;
  logic [PROFILE_W-1:0] profile;
  record_t [RECS_PER_ITEM-1:0] rec;
  logic [RECS_PER_ITEM-1:0] rec_valid;
  logic [RECS_PER_ITEM-1:0] rec_estimate;
  logic sw_done;
  pol_resp_t sw_resp;

  always_comb begin
    logic [REC_COUNT_W-1:0] count;

    write = 1'b0;
    row = i_row;
    outcome = POL_NONE;
    exceed = 1'b0;
    profile_known = 1'b0;
    profile = '0;
    rec = '0;
    rec_valid = '0;
    rec_estimate = '0;
    count = '0;
    sw_done = sw_pol;
    sw_resp = '0;
    sw_resp.set = set;

    if (init) begin
      write = 1'b1;
      row   = '0;
    end

    // headers
    if (bucket_case) begin
      outcome = conform ? POL_CONFORM : POL_EXCEED;
      exceed = !conform;
      profile_known = 1'b1;
      profile = hit_entry.profile;
      if (conform) begin
        write = 1'b1;
        row.way[hit_way].tat = conform_tat;
      end else if (refresh) begin
        write = 1'b1;
        row.way[hit_way].expiry = ms + i_bank.hold_ms;
      end
    end else if (hdr) begin
      outcome = POL_NOT_LISTED;
      if (i_cross && store) begin
        outcome = POL_DETECTED;
        exceed = !detect_fits;
        profile_known = 1'b1;
        profile = i_bank.detect_profile;
      end else if (i_cross) begin
        outcome = POL_REFUSED;
      end
    end

    // inserts
    if ((hdr && i_cross && store) || (sw_insert && store)) begin
      write = 1'b1;
      row.way[target] = new_entry;
      if (release_old) begin
        rec[count[1:0]] = release_record(i_row.way[target], release_cause, target, set);
        rec_valid[count[1:0]] = 1'b1;
        count += REC_COUNT_W'(1);
      end
      rec[count[1:0]].kind = REC_INSERT;
      rec[count[1:0]].cause = hdr ? CAUSE_INS_DETECTED : CAUSE_INS_SOFTWARE;
      rec[count[1:0]].way = target;
      rec[count[1:0]].set = set;
      rec[count[1:0]].key = i_s8.key;
      rec[count[1:0]].profile = new_entry.profile;
      rec[count[1:0]].is_static = new_entry.is_static;
      rec_valid[count[1:0]] = 1'b1;
      rec_estimate[count[1:0]] = hdr;
    end

    // refusals of a header, one overflow record per set and window for a full set
    if (overflow_case && (stale || overflow_new)) begin
      rec[0].kind = REC_OVERFLOW;
      rec[0].cause = stale ? CAUSE_OVF_STALE : CAUSE_OVF_FULL;
      rec[0].set = set;
      rec[0].key = i_s8.key;
      rec[0].profile = i_bank.detect_profile;
      rec_valid[0] = 1'b1;
      rec_estimate[0] = 1'b1;
    end
    if (overflow_case && !stale && overflow_new) begin
      write = 1'b1;
      row.ovf.valid = 1'b1;
      row.ovf.stamp = i_s8.ctx.epoch;
    end

    // software ops
    if (sw_insert && listed) begin
      write = 1'b1;
      row.way[hit_way].is_static = i_sw_cmd.is_static;
      row.way[hit_way].profile = i_sw_cmd.profile;
      row.way[hit_way].expiry = ms + sw_hold;
    end
    if (sw_delete && found) begin
      write = 1'b1;
      row.way[found_way].valid = 1'b0;
      rec[0] = release_record(found_entry, CAUSE_REL_DELETE, found_way, set);
      rec_valid[0] = 1'b1;
    end

    if (sw_insert) begin
      if (listed || store) begin
        sw_resp.result = listed ? RES_UPDATED : RES_OK;
        sw_resp.way = listed ? hit_way : target;
        sw_resp.valid = 1'b1;
        sw_resp.is_static = i_sw_cmd.is_static;
        sw_resp.profile = i_sw_cmd.profile;
        sw_resp.expiry = ms + sw_hold;
        sw_resp.tat = listed ? hit_entry.tat : now;
      end else begin
        sw_resp.result = stale ? RES_STALE : RES_FULL;
      end
    end else if (found) begin
      sw_resp.result = RES_OK;
      sw_resp.way = found_way;
      sw_resp.valid = 1'b1;
      sw_resp.is_static = found_entry.is_static;
      sw_resp.profile = found_entry.profile;
      sw_resp.expiry = found_entry.expiry;
      sw_resp.tat = found_entry.tat;
    end else begin
      sw_resp.result = RES_NOT_FOUND;
    end

    // scan ops release expired auto entries in way order and retire an old overflow stamp
    if (scan) begin
      for (int w = 0; w < POL_WAYS; w++) begin
        if (expired_auto[w]) begin
          write = 1'b1;
          row.way[w].valid = 1'b0;
          rec[count[1:0]] = release_record(i_row.way[w], CAUSE_REL_EXPIRY, POL_WAY_W'(w), set);
          rec_valid[count[1:0]] = 1'b1;
          count += REC_COUNT_W'(1);
        end
      end
      if (i_row.ovf.valid &&
          ((i_s8.ctx.epoch - i_row.ovf.stamp) >= STAMP_BITS'(STAMP_AGE_LIMIT))) begin
        write = 1'b1;
        row.ovf.valid = 1'b0;
      end
    end
  end

  // decision at s8
  logic s8_ok;

  assign s8_ok = (i_write == write) && (!write || same_row(
      i_row_out, row
  )) && (i_outcome == outcome) && (i_exceed == exceed) &&
      (!profile_known || (i_profile == profile));

  // records and software result at s9
  logic bucket_r;
  logic insert_r;
  logic overflow_r;
  logic sw_r;
  logic scan_r;
  logic other_r;
  record_t [RECS_PER_ITEM-1:0] rec_r;
  logic [RECS_PER_ITEM-1:0] rec_valid_r;
  logic [RECS_PER_ITEM-1:0] rec_estimate_r;
  logic sw_done_r;
  pol_resp_t sw_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bucket_r <= 1'b0;
      insert_r <= 1'b0;
      overflow_r <= 1'b0;
      sw_r <= 1'b0;
      scan_r <= 1'b0;
      other_r <= 1'b0;
    end else begin
      bucket_r <= bucket_case;
      insert_r <= insert_case;
      overflow_r <= overflow_case;
      sw_r <= sw_pol;
      scan_r <= scan_case;
      other_r <= other_case;
    end
    rec_r <= rec;
    rec_valid_r <= rec_valid;
    rec_estimate_r <= rec_estimate;
    sw_done_r <= sw_done;
    sw_resp_r <= sw_resp;
  end

  logic s9_rec_ok;
  logic s9_ok;

  always_comb begin
    record_t expected;
    s9_rec_ok = i_s9_rec_valid == rec_valid_r;
    for (int i = 0; i < RECS_PER_ITEM; i++) begin
      expected = rec_r[i];
      if (rec_estimate_r[i]) begin
        expected.value = 32'(i_s9_estimate);
      end
      s9_rec_ok &= !rec_valid_r[i] || (i_s9_rec[i] == expected);
    end
  end

  assign s9_ok = s9_rec_ok && (i_s9_sw_done == sw_done_r) &&
      (!sw_done_r || (i_s9_sw_resp == sw_resp_r));

  assign o_bucket_ok = !(bucket_case && !s8_ok) && !(bucket_r && !s9_ok);
  assign o_insert_ok = !(insert_case && !s8_ok) && !(insert_r && !s9_ok);
  assign o_overflow_ok = !(overflow_case && !s8_ok) && !(overflow_r && !s9_ok);
  assign o_sw_ok = !(sw_pol && !s8_ok) && !(sw_r && !s9_ok);
  assign o_scan_ok = !(scan_case && !s8_ok) && !(scan_r && !s9_ok);
  assign o_other_ok = !(other_case && !s8_ok) && !(other_r && !s9_ok);

`ifndef SYNTHESIS
  p_ref_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bucket_ok);
  p_ref_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_insert_ok);
  p_ref_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow_ok);
  p_ref_sw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sw_ok);
  p_ref_scan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scan_ok);
  p_ref_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_other_ok);
`endif

endmodule
