module shm_sketch
  import shm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // items carry fields that other units use
    input  item_t                   i_s4,
    input  item_t                   i_s5,
    input  item_t                   i_s6,
    input  item_t                   i_s7,
    input  item_t                   i_s8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [CNT_W-1:0] i_s7_threshold,
    input  logic        [CNT_W-1:0] i_s8_threshold,
    /* verilator lint_off UNUSEDSIGNAL */  // key and arg belong to blacklist ops
    input  sw_cmd_t                 i_sw_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_s8_listed,
    input  logic                    i_s8_can_insert,
    output sk_outcome_e             o_s8_outcome,
    output logic                    o_s8_insert_req,
    output logic                    o_s8_retry,
    output logic                    o_s9_sw_done,
    output sw_resp_t                o_s9_sw_resp
);

  // written rows of the items at s9 to s12
  localparam int HOPS = 4;
  localparam logic [STAMP_BITS-1:0] AGE_LIMIT = STAMP_BITS'(STAMP_AGE_LIMIT);
  localparam int THIRD_SCALE = 171;
  localparam int THIRD_SHIFT = 9;
  localparam int THIRD_W = CNT_W + THIRD_SHIFT;

  typedef struct packed {
    logic [SK_SET_W-1:0] set;
    sk_claim_t           claim;
    sk_row_t             row;
    sk_counts_t          counts;
  } sk_write_t;

  typedef struct packed {
    logic [SK_WAYS-1:0] fresh;
    logic [SK_WAYS-1:0] held;
    logic [SK_WAYS-1:0] held_reported;
    logic [SK_WAYS-1:0] hit;
    logic [SK_WAYS-1:0] expired;
    logic               admitted;
  } sk_match_t;

  typedef struct packed {
    logic [SK_WAYS-1:0]         established;
    logic [SK_WAYS-1:0]         active;
    logic [SK_WAYS-1:0]         refuses;
    logic [SK_WAYS-1:0]         untouched;
    sk_activity_t [SK_WAYS-1:0] refused_activity;
    sk_activity_t [SK_WAYS-1:0] beside_activity;
    sk_activity_t [SK_WAYS-1:0] start_activity;
    logic                       even_activity;
    logic                       lower_activity_way;
    logic                       fewer_ones_way;
    logic                       tie_way;
  } sk_rank_t;

  if (SK_WAYS != 2) begin : g_ways_check
    $error("shm_sketch chooses between exactly two ways");
  end

  function automatic logic [CNT_W-1:0] ones(logic [BM_BITS-1:0] bits);
    logic [BM_BITS-1:0][CNT_W-1:0] sum;
    for (int i = 0; i < BM_BITS; i++) begin
      sum[i] = CNT_W'(bits[i]);
    end
    for (int unsigned width = BM_BITS / 2; width >= 1; width = width >> 1) begin
      for (int unsigned i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  function automatic sk_match_t match(sk_row_t r, sk_claim_t claim, logic [STAMP_BITS-1:0] epoch,
                                      logic [FP_BITS-1:0] fp, logic admit, logic overdue);
    sk_match_t result;
    logic [STAMP_BITS-1:0] age;
    for (int w = 0; w < SK_WAYS; w++) begin
      age = epoch - r[w].stamp;
      result.fresh[w] = r[w].valid && !overdue && (r[w].stamp == epoch);
      result.held[w] = result.fresh[w] ||
          (r[w].valid && r[w].reported && !overdue && (age < AGE_LIMIT));
      result.held_reported[w] = result.held[w] && r[w].reported;
      result.hit[w] = result.held[w] && (r[w].fp == fp);
      result.expired[w] = r[w].valid && (overdue || (age >= AGE_LIMIT));
    end
    result.admitted = admit || (claim.valid && (claim.tag == fp[SK_CLAIM_BITS-1:0]));
    return result;
  endfunction

  function automatic logic is_sketch_op(sw_op_e op);
    return (op == OP_SK_INSERT) || (op == OP_SK_DELETE) || (op == OP_SK_READ);
  endfunction

  // floor(value / 3) as a multiply by 171 / 512
  function automatic logic [CNT_W-1:0] third(logic [CNT_W-1:0] value);
    logic [THIRD_W-1:0] product;
    product = THIRD_W'(value) * THIRD_W'(THIRD_SCALE);
    return CNT_W'(product >> THIRD_SHIFT);
  endfunction

  function automatic bit third_exact();
    int quotient;
    for (int value = 0; value < 2 ** CNT_W; value++) begin
      quotient = int'(third(CNT_W'(value)));
      if ((3 * quotient > value) || (3 * quotient + 3 <= value)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  if (!third_exact()) begin : g_third_check
    $error("shm_sketch needs a wider multiply for a third of the threshold");
  end

  function automatic sk_rank_t rank(sk_row_t r, sk_counts_t ones_count,
                                    logic [SK_WAYS-1:0] held_way, logic [SK_WAYS-1:0] reported_way,
                                    logic [CNT_W-1:0] established_ones, logic claim_only);
    sk_rank_t result;
    sk_activity_t lowered;
    for (int w = 0; w < SK_WAYS; w++) begin
      result.established[w] = reported_way[w] ||
          (held_way[w] && (ones_count[w] >= established_ones));
      result.active[w] = r[w].activity != '0;
    end

    // decision terms of each way
    for (int w = 0; w < SK_WAYS; w++) begin
      lowered = result.active[w] ? r[w].activity - 1'b1 : '0;

      // a header admitted only by the claim waits beside an established way
      result.refuses[w] = result.active[w] && !(claim_only && result.established[1-w]);
      result.refused_activity[w] = (!result.established[w] && result.established[1-w]) ? '0 :
          lowered;

      // a take caps the other way at 1, a replacement lowers it by one
      result.beside_activity[w] = (&held_way) ? lowered : sk_activity_t'(result.active[w]);
      result.untouched[w] = (r[w].activity <= sk_activity_t'(1)) && !r[w].newest;
      result.start_activity[w] = sk_activity_t'(!held_way[w] && held_way[1-w] &&
                                                result.active[1-w]);
    end
    result.even_activity = r[1].activity == r[0].activity;
    result.lower_activity_way = r[1].activity < r[0].activity;
    result.fewer_ones_way = ones_count[1] < ones_count[0];
    result.tie_way = (|result.established || result.active[0]) ? result.fewer_ones_way :
        r[0].newest;
    return result;
  endfunction

  logic                       lookup;
  logic                       access;
  logic        [SK_ROW_W-1:0] rd_data;
  sk_set_t                    rd_set;

  logic        [    HOPS-1:0] wr_en_r;
  sk_write_t   [    HOPS-1:0] wr_r;
  logic                       wr_en_nxt;
  sk_write_t                  wr_nxt;

  sk_counts_t                 s7_ram_counts;
  logic        [    HOPS-1:0] s7_match;
  logic                       s7_load;
  sk_claim_t                  s8_claim_nxt;
  sk_row_t                    s8_row_nxt;
  sk_counts_t                 s8_counts_nxt;
  logic                       s8_overdue_nxt;
  logic        [ BM_BITS-1:0] s8_bit_mask_nxt;
  logic        [   CNT_W-1:0] s8_sw_count_nxt;
  sk_match_t                  s8_match_nxt;
  logic        [   CNT_W-1:0] s8_established_nxt;
  sk_claim_t                  s8_claim_r;
  sk_row_t                    s8_row_r;
  sk_counts_t                 s8_counts_r;
  logic                       s8_overdue_r;
  logic        [ BM_BITS-1:0] s8_bit_mask_r;
  logic        [   CNT_W-1:0] s8_sw_count_r;
  sk_match_t                  s8_match_r;
  logic        [   CNT_W-1:0] s8_established_r;

  logic                       hop;
  sk_claim_t                  claim;
  sk_row_t                    row;
  sk_counts_t                 counts;
  sk_match_t                  hop_match;
  sk_match_t                  matched;
  logic        [   CNT_W-1:0] established_ones;
  sk_rank_t                   s8_rank;
  sk_rank_t                   hop_rank;
  sk_rank_t                   ranked;
  logic        [ SK_WAYS-1:0] fresh;
  logic        [ SK_WAYS-1:0] held;
  logic        [ SK_WAYS-1:0] held_reported;
  logic        [ SK_WAYS-1:0] hit;
  logic        [ SK_WAYS-1:0] expired;
  logic        [ SK_WAYS-1:0] way_bit_seen;
  logic                       hit_any;
  logic                       admitted;
  logic                       contested;
  logic                       candidate;
  logic                       way;
  sk_slot_t                   slot;
  logic        [   CNT_W-1:0] slot_count;
  sk_slot_t                   freed_slot;
  sk_slot_t                   other_slot;

  logic                       hdr_item;
  logic                       hdr_active;
  logic                       bit_seen;
  logic        [   CNT_W-1:0] hdr_count;
  logic        [ BM_BITS-1:0] hdr_bitmap;
  logic                       refused;
  logic                       tracked;
  logic                       reported_hit;
  logic                       crossing;
  sk_slot_t                   hdr_slot;
  sk_slot_t                   sw_slot;
  logic                       sw_active;
  logic                       scan_active;

  sk_outcome_e                outcome;
  logic                       insert_req;
  logic                       retry;
  logic                       sw_done_nxt;
  sw_resp_t                   sw_resp_nxt;
  logic                       sw_done_r;
  sw_resp_t                   sw_resp_r;

  // table
  // the blacklist decides sk_read of a header only at s4, so every header looks up its live copy
  // there and the items that turn out not to read skip the macro access at s6
  always_comb begin
    case (i_s4.ctx.kind)
      ITEM_HDR:  lookup = i_s4.valid;
      ITEM_SW:   lookup = i_s4.valid && is_sketch_op(i_sw_cmd.op);
      ITEM_SCAN: lookup = i_s4.valid && i_s4.ctx.scan_sk;
      default:   lookup = 1'b0;
    endcase
  end

  assign access = i_s6.valid && i_s6.sk_read;

  shm_ram_1r1w #(
      .DEPTH        (SK_SETS),
      .WIDTH        (SK_ROW_W),
      .LIVE_IN_FLOPS(1'b0)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rd_en    (lookup),
      .i_rd_addr  (i_s4.hash.sk_set),
      .i_rd_access(access),
      .o_rd_data  (rd_data),
      .i_wr_en    (wr_en_r[0]),
      .i_wr_addr  (wr_r[0].set),
      .i_wr_data  (SK_ROW_W'({wr_r[0].claim, wr_r[0].row}))
  );

  assign rd_set = sk_set_t'(rd_data);

  // s7 forwarding and counts
  always_comb begin
    for (int w = 0; w < SK_WAYS; w++) begin
      s7_ram_counts[w] = ones(rd_set.ways[w].bitmap);
    end
  end

  always_comb begin
    for (int h = 0; h < HOPS; h++) begin
      s7_match[h] = wr_en_r[h] && (wr_r[h].set == i_s7.hash.sk_set);
    end
  end

  // the oldest hop is applied first, so the youngest match wins
  always_comb begin
    s8_claim_nxt = rd_set.claim;
    s8_row_nxt = rd_set.ways;
    s8_counts_nxt = s7_ram_counts;
    for (int h = HOPS - 1; h >= 0; h--) begin
      if (s7_match[h]) begin
        s8_claim_nxt = wr_r[h].claim;
        s8_row_nxt = wr_r[h].row;
        s8_counts_nxt = wr_r[h].counts;
      end
    end
  end

  // set, bit and match terms kept out of the s8 loop
  assign s8_overdue_nxt = (i_s7.hash.sk_set < i_s7.ctx.sweep_pos) ? i_s7.ctx.cur_pass_old :
      i_s7.ctx.prev_pass_old;
  assign s8_bit_mask_nxt = BM_BITS'(1'b1) << i_s7.hash.bit_index;
  assign s8_sw_count_nxt = ones(i_sw_cmd.bitmap);
  assign s8_match_nxt = match(
      s8_row_nxt, s8_claim_nxt, i_s7.ctx.epoch, i_s7.hash.fp, i_s7.hash.admit, s8_overdue_nxt
  );
  assign s8_established_nxt = third(i_s7_threshold);
  assign s7_load = i_s7.valid && i_s7.sk_read;

  always_ff @(posedge i_clk) begin
    if (s7_load) begin
      s8_claim_r <= s8_claim_nxt;
      s8_row_r <= s8_row_nxt;
      s8_counts_r <= s8_counts_nxt;
      s8_overdue_r <= s8_overdue_nxt;
      s8_bit_mask_r <= s8_bit_mask_nxt;
      s8_sw_count_r <= s8_sw_count_nxt;
      s8_match_r <= s8_match_nxt;
      s8_established_r <= s8_established_nxt;
    end
  end

  // last hop
  // the forwarded row is matched beside the set compare to keep the compares out of the s8 loop
  assign hop = wr_en_r[0] && (wr_r[0].set == i_s8.hash.sk_set);
  assign claim = hop ? wr_r[0].claim : s8_claim_r;
  assign row = hop ? wr_r[0].row : s8_row_r;
  assign counts = hop ? wr_r[0].counts : s8_counts_r;
  assign hop_match = match(
      wr_r[0].row, wr_r[0].claim, i_s8.ctx.epoch, i_s8.hash.fp, i_s8.hash.admit, s8_overdue_r
  );
  assign matched = hop ? hop_match : s8_match_r;

  // replacement ranks of both rows, so that only the select by hop is on the s8 loop
  // the established level comes from s7, because the item's bank is not written while it is in flight
  assign established_ones = s8_established_r;
  assign s8_rank = rank(
      s8_row_r,
      s8_counts_r,
      s8_match_r.held,
      s8_match_r.held_reported,
      established_ones,
      !i_s8.hash.admit && s8_match_r.admitted
  );
  assign hop_rank = rank(
      wr_r[0].row,
      wr_r[0].counts,
      hop_match.held,
      hop_match.held_reported,
      established_ones,
      !i_s8.hash.admit && hop_match.admitted
  );
  assign ranked = hop ? hop_rank : s8_rank;

  // match
  assign fresh = matched.fresh;
  assign held = matched.held;
  assign held_reported = matched.held_reported;
  assign hit = matched.hit;
  assign expired = matched.expired;

  always_comb begin
    for (int w = 0; w < SK_WAYS; w++) begin
      way_bit_seen[w] = |(row[w].bitmap & s8_bit_mask_r);
    end
  end

  // candidate of an admitted miss into two held ways
  assign contested = (&held) && !(&held_reported);
  always_comb begin
    if (^held_reported) begin
      candidate = held_reported[0];
    end else if (^ranked.established) begin
      candidate = ranked.established[0];
    end else if (!ranked.even_activity) begin
      candidate = ranked.lower_activity_way;
    end else begin
      candidate = ranked.tie_way;
    end
  end

  // way choice
  assign hit_any  = |hit;
  assign hdr_item = i_s8.ctx.kind == ITEM_HDR;
  always_comb begin
    if (hit_any) begin
      way = hit[1];
    end else if (!held[0]) begin
      way = 1'b0;
    end else if (!held[1]) begin
      way = 1'b1;
    end else if (hdr_item) begin
      way = candidate;
    end else begin
      way = ranked.fewer_ones_way;
    end
  end

  assign slot = row[way];
  assign slot_count = counts[way];

  always_comb begin
    freed_slot = slot;
    freed_slot.valid = 1'b0;
  end

  // the way beside an allocation
  always_comb begin
    other_slot = row[!way];
    other_slot.activity = ranked.beside_activity[!way];
    other_slot.newest = 1'b0;
  end

  // header update
  assign hdr_active = i_s8.valid && hdr_item && !i_s8_listed;
  assign bit_seen = way_bit_seen[way];
  assign hdr_count = hit_any ? slot_count + CNT_W'(!bit_seen) : CNT_W'(1);
  assign hdr_bitmap = hit_any ? (slot.bitmap | s8_bit_mask_r) : s8_bit_mask_r;

  // replacement rule
  assign admitted = matched.admitted;
  assign refused = !hit_any && admitted && contested && ranked.refuses[way];
  assign tracked = hit_any ||
      (admitted && !(&held_reported) && !(contested && ranked.active[way]));
  assign reported_hit = hit_any && slot.reported;
  assign crossing = tracked && !reported_hit && (hdr_count >= i_s8_threshold);

  always_comb begin
    hdr_slot.valid = 1'b1;
    hdr_slot.reported = crossing && !i_s8_can_insert;
    hdr_slot.activity = hit_any ? slot.activity : ranked.start_activity[way];
    if (hit_any && !bit_seen && (slot.activity != SK_ACTIVITY_W'(SK_ACTIVITY_MAX))) begin
      hdr_slot.activity = slot.activity + 1'b1;
    end
    hdr_slot.newest = !hit_any || slot.newest;
    hdr_slot.stamp = i_s8.ctx.epoch;
    hdr_slot.fp = i_s8.hash.fp;
    hdr_slot.bitmap = hdr_bitmap;
  end

  // software slot
  always_comb begin
    sw_slot.valid = 1'b1;
    sw_slot.reported = 1'b0;
    sw_slot.activity = '0;
    sw_slot.newest = 1'b0;
    sw_slot.stamp = i_s8.ctx.epoch;
    sw_slot.fp = i_s8.hash.fp;
    sw_slot.bitmap = i_sw_cmd.bitmap;
  end

  assign sw_active   = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) && is_sketch_op(i_sw_cmd.op);
  assign scan_active = i_s8.valid && (i_s8.ctx.kind == ITEM_SCAN) && i_s8.ctx.scan_sk;

  // decision
  always_comb begin
    outcome = SK_SKIPPED;
    insert_req = 1'b0;
    retry = 1'b0;
    wr_en_nxt = 1'b0;
    wr_nxt.set = i_s8.hash.sk_set;
    wr_nxt.claim = claim;
    wr_nxt.row = row;
    wr_nxt.counts = counts;
    sw_done_nxt = 1'b0;
    sw_resp_nxt = '0;

    // a header that is not counted only acts on a reported slot
    if (hdr_active) begin
      if (reported_hit) begin
        outcome = SK_REPORTED;
        insert_req = 1'b1;
        retry = 1'b1;
        if (i_s8_can_insert) begin
          wr_en_nxt = 1'b1;
          wr_nxt.row[way] = freed_slot;
        end else begin
          // restamp only an old stamp, to avoid a write on every header
          wr_en_nxt = !fresh[way];
          wr_nxt.row[way].stamp = i_s8.ctx.epoch;
        end
      end else if (!i_s8.counted) begin
        outcome = SK_SKIPPED;
      end else if (!tracked) begin
        outcome = SK_UNTRACKED;
        if (refused) begin
          wr_en_nxt = 1'b1;
          wr_nxt.claim.valid = 1'b1;
          wr_nxt.claim.tag = i_s8.hash.fp[SK_CLAIM_BITS-1:0];
          wr_nxt.row[way].activity = ranked.refused_activity[way];
        end
      end else if (crossing) begin
        outcome = SK_CROSSING;
        insert_req = 1'b1;
        if (i_s8_can_insert) begin
          // a take of an empty way still writes when it changes the other way or the claim
          wr_en_nxt = slot.valid || !ranked.untouched[!way] || claim.valid;
          wr_nxt.row[way] = freed_slot;
        end else begin
          wr_en_nxt = 1'b1;
          wr_nxt.row[way] = hdr_slot;
          wr_nxt.counts[way] = hdr_count;
        end
        if (!hit_any) begin
          wr_nxt.claim = '0;
          wr_nxt.row[!way] = other_slot;
        end
      end else begin
        outcome = SK_COUNTED;
        wr_en_nxt = !(hit_any && bit_seen);
        wr_nxt.row[way] = hdr_slot;
        wr_nxt.counts[way] = hdr_count;
        if (!hit_any) begin
          wr_nxt.claim = '0;
          wr_nxt.row[!way] = other_slot;
        end
      end
    end

    if (sw_active) begin
      sw_done_nxt = 1'b1;
      sw_resp_nxt.set = 16'(i_s8.hash.sk_set);
      sw_resp_nxt.result = hit_any ? RES_OK : RES_NOT_FOUND;
      if (i_sw_cmd.op == OP_SK_INSERT) begin
        sw_resp_nxt.result = RES_OK;
        sw_resp_nxt.way = 2'(way);
        wr_en_nxt = 1'b1;
        wr_nxt.row[way] = sw_slot;
        wr_nxt.counts[way] = s8_sw_count_r;
      end else if (i_sw_cmd.op == OP_SK_DELETE) begin
        sw_resp_nxt.way = hit_any ? 2'(way) : 2'd0;
        wr_en_nxt = hit_any;
        wr_nxt.row[way] = freed_slot;
      end else if (hit_any) begin
        sw_resp_nxt.way = 2'(way);
        sw_resp_nxt.count = slot_count;
        sw_resp_nxt.reported = slot.reported;
        sw_resp_nxt.stamp = slot.stamp;
        sw_resp_nxt.bitmap = slot.bitmap;
      end
    end

    if (scan_active) begin
      wr_en_nxt = |expired;
      for (int w = 0; w < SK_WAYS; w++) begin
        if (expired[w]) begin
          wr_nxt.row[w].valid = 1'b0;
        end
      end
    end

    if (i_s8.valid && (i_s8.ctx.kind == ITEM_INIT)) begin
      wr_en_nxt = 1'b1;
      wr_nxt.claim = '0;
      wr_nxt.row = '0;
      wr_nxt.counts = '0;
    end
  end

  assign o_s8_outcome = outcome;
  assign o_s8_insert_req = insert_req;
  assign o_s8_retry = retry;

  // s9 and the forwarding hops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      wr_en_r <= {wr_en_r[HOPS-2:0], wr_en_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_en_nxt) begin
      wr_r[0] <= wr_nxt;
    end
  end

  for (genvar h = 1; h < HOPS; h++) begin : g_hop
    always_ff @(posedge i_clk) begin
      if (wr_en_r[h-1]) begin
        wr_r[h] <= wr_r[h-1];
      end
    end
  end

  // software response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_done_r <= 1'b0;
    end else begin
      sw_done_r <= sw_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sw_done_nxt) begin
      sw_resp_r <= sw_resp_nxt;
    end
  end

  assign o_s9_sw_done = sw_done_r;
  assign o_s9_sw_resp = sw_resp_r;

`ifndef SYNTHESIS
  logic wr_twin;
  logic s5_read;
  logic s7_read;
  logic s8_sw;
  logic sw_insert;
  logic hdr_refusal;
  logic hdr_allocation;
  logic hdr_contest;
  logic hdr_claim_wait;
  logic hdr_hit_write;
  logic take;
  logic even_activity;
  logic [SK_WAYS-1:0] rest_kept;
  logic [SK_WAYS-1:0] activity_lowered;
  logic [SK_WAYS-1:0] way_established;
  sk_activity_t hit_activity;
  sk_activity_t start_activity;
  sk_activity_t capped_other;

  function automatic sk_slot_t slot_rest(sk_slot_t s);
    sk_slot_t result;
    result = s;
    result.activity = '0;
    result.newest = 1'b0;
    return result;
  endfunction

  function automatic logic lowered(sk_activity_t old_activity, sk_activity_t new_activity);
    return (old_activity == '0) ? (new_activity == '0) : (new_activity == old_activity - 1'b1);
  endfunction

  assign s5_read = i_s5.valid && i_s5.sk_read;
  assign s7_read = i_s7.valid && i_s7.sk_read;
  assign s8_sw = i_s8.valid && (i_s8.ctx.kind == ITEM_SW);
  assign sw_insert = sw_active && (i_sw_cmd.op == OP_SK_INSERT);
  assign hdr_refusal = hdr_active && i_s8.counted && refused;
  assign hdr_allocation = hdr_active && i_s8.counted && !hit_any && tracked;
  assign hdr_contest = hdr_active && i_s8.counted && !hit_any && admitted && contested;
  assign hdr_claim_wait = hdr_contest && !i_s8.hash.admit && (row[way].activity != '0) &&
      way_established[!way];
  assign hdr_hit_write = hdr_active && i_s8.counted && hit_any && !reported_hit && wr_en_nxt &&
      wr_nxt.row[way].valid;
  assign hit_activity = (bit_seen || (&slot.activity)) ? slot.activity : slot.activity + 1'b1;
  assign take = !(&held);
  assign start_activity = SK_ACTIVITY_W'(take && held[!way] && (row[!way].activity != '0));
  assign capped_other = (row[!way].activity > SK_ACTIVITY_W'(1)) ? SK_ACTIVITY_W'(1) :
      row[!way].activity;

  always_comb begin
    for (int w = 0; w < SK_WAYS; w++) begin
      rest_kept[w] = slot_rest(wr_nxt.row[w]) == slot_rest(row[w]);
      activity_lowered[w] = lowered(row[w].activity, wr_nxt.row[w].activity);
      way_established[w] = held_reported[w] || (held[w] && (counts[w] >= s8_established_r));
    end
  end

  assign even_activity = row[0].activity == row[1].activity;

  assign wr_twin = wr_nxt.row[0].valid && wr_nxt.row[1].valid &&
      (wr_nxt.row[0].stamp == wr_nxt.row[1].stamp) && (wr_nxt.row[0].fp == wr_nxt.row[1].fp);

  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s8.valid && i_s8.sk_read |-> !(&hit));

  // an overdue set reads as empty, so a header may allocate its own fingerprint twice there
  a_no_twin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en_nxt && (i_s8.ctx.kind != ITEM_INIT) && !s8_overdue_r |-> !wr_twin);

  a_write_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en_nxt |-> i_s8.valid);

  a_insert_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s8_insert_req |-> i_s8.valid && (i_s8.ctx.kind == ITEM_HDR));

  a_retry_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s8_retry |-> o_s8_insert_req);

  a_counted_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s8.valid && (i_s8.ctx.kind == ITEM_HDR) && i_s8.counted && !i_s8.sk_read |-> i_s8_listed);

  a_write_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_en_nxt && (i_s8.ctx.kind != ITEM_INIT) |-> i_s8.sk_read);

  // read data lines up with the items that asked for it
  a_read_s5 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s5_read |-> $past(lookup));

  a_read_s6 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(lookup, 2));

  a_read_s7 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s7_read |-> $past(access));

  a_sw_done_sketch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s9_sw_done |-> $past(s8_sw));

  // activity and newest flag
  a_header_change_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_active |-> wr_en_nxt || ((wr_nxt.row == row) && (wr_nxt.claim == claim)));

  a_tie_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_contest && (way_established == '0) && even_activity && (row[0].activity == '0) |->
        way == row[0].newest);

  a_tie_fewer_ones :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_contest && !(|held_reported) && (way_established[0] == way_established[1]) &&
        even_activity && ((&way_established) || (row[0].activity != '0)) |->
        way == (counts[1] < counts[0]));

  a_refusal_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_refusal |-> wr_en_nxt && (row[way].activity != '0) && (&rest_kept) &&
        (wr_nxt.row[way].newest == row[way].newest) && (wr_nxt.counts == counts));

  a_refusal_leaves_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_refusal |-> wr_nxt.row[!way] == row[!way]);

  a_refusal_cost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_refusal |-> ((!way_established[way] && way_established[!way]) ?
        (wr_nxt.row[way].activity == '0) : activity_lowered[way]));

  a_claim_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_claim_wait |-> !wr_en_nxt && !hdr_refusal && (outcome == SK_UNTRACKED));

  a_refusal_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_refusal |-> wr_nxt.claim.valid && (wr_nxt.claim.tag == i_s8.hash.fp[SK_CLAIM_BITS-1:0]));

  a_allocation_lowers_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_allocation |-> (take ? (wr_nxt.row[!way].activity == capped_other) :
        activity_lowered[!way]) && !wr_nxt.row[!way].newest && rest_kept[!way] &&
        !wr_nxt.claim.valid);

  // only a refusal or an allocation by a header writes the claim
  a_claim_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s8.valid && (i_s8.ctx.kind != ITEM_INIT) && !hdr_refusal && !hdr_allocation |->
        wr_nxt.claim == claim);

  a_new_slot_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_allocation && wr_nxt.row[way].valid |->
        wr_en_nxt && (wr_nxt.row[way].activity == start_activity) && wr_nxt.row[way].newest);

  a_sw_insert_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sw_insert |-> wr_en_nxt && (wr_nxt.row[way].activity == '0) && !wr_nxt.row[way].newest &&
        (wr_nxt.row[!way] == row[!way]));

  a_hit_activity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_hit_write |-> wr_nxt.row[way].activity == hit_activity);

  a_hit_keeps_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_hit_write |-> (wr_nxt.row[way].newest == slot.newest) && (wr_nxt.row[!way] == row[!way]));
`endif

endmodule
