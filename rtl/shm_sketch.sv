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

  typedef struct packed {
    logic [SK_SET_W-1:0] set;
    sk_row_t             row;
    sk_counts_t          counts;
  } sk_write_t;

  typedef struct packed {
    logic [SK_WAYS-1:0] fresh;
    logic [SK_WAYS-1:0] held;
    logic [SK_WAYS-1:0] held_reported;
    logic [SK_WAYS-1:0] hit;
    logic [SK_WAYS-1:0] expired;
  } sk_match_t;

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

  function automatic sk_match_t match(sk_row_t r, logic [STAMP_BITS-1:0] epoch,
                                      logic [FP_BITS-1:0] fp, logic overdue);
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
    return result;
  endfunction

  function automatic logic is_sketch_op(sw_op_e op);
    return (op == OP_SK_INSERT) || (op == OP_SK_DELETE) || (op == OP_SK_READ);
  endfunction

  logic                       lookup;
  logic                       access;
  logic        [SK_ROW_W-1:0] rd_data;
  sk_row_t                    rd_row;

  logic        [    HOPS-1:0] wr_en_r;
  sk_write_t   [    HOPS-1:0] wr_r;
  logic                       wr_en_nxt;
  sk_write_t                  wr_nxt;

  sk_counts_t                 s7_ram_counts;
  logic        [    HOPS-1:0] s7_match;
  logic                       s7_load;
  sk_row_t                    s8_row_nxt;
  sk_counts_t                 s8_counts_nxt;
  logic                       s8_overdue_nxt;
  logic        [ BM_BITS-1:0] s8_bit_mask_nxt;
  logic        [   CNT_W-1:0] s8_sw_count_nxt;
  sk_match_t                  s8_match_nxt;
  sk_row_t                    s8_row_r;
  sk_counts_t                 s8_counts_r;
  logic                       s8_overdue_r;
  logic        [ BM_BITS-1:0] s8_bit_mask_r;
  logic        [   CNT_W-1:0] s8_sw_count_r;
  sk_match_t                  s8_match_r;

  logic                       hop;
  sk_row_t                    row;
  sk_counts_t                 counts;
  sk_match_t                  hop_match;
  sk_match_t                  matched;
  logic        [ SK_WAYS-1:0] fresh;
  logic        [ SK_WAYS-1:0] held;
  logic        [ SK_WAYS-1:0] held_reported;
  logic        [ SK_WAYS-1:0] hit;
  logic        [ SK_WAYS-1:0] expired;
  logic        [ SK_WAYS-1:0] way_bit_seen;
  logic                       hit_any;
  logic                       way;
  sk_slot_t                   slot;
  logic        [   CNT_W-1:0] slot_count;
  sk_slot_t                   freed_slot;

  logic                       hdr_item;
  logic                       hdr_active;
  logic                       bit_seen;
  logic        [   CNT_W-1:0] hdr_count;
  logic        [ BM_BITS-1:0] hdr_bitmap;
  logic        [ SK_WAYS-1:0] way_replaceable;
  logic                       tracked;
  logic                       spare;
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
      .i_wr_data  (SK_ROW_W'(wr_r[0].row))
  );

  assign rd_row = sk_row_t'(rd_data);

  // s7 forwarding and counts
  always_comb begin
    for (int w = 0; w < SK_WAYS; w++) begin
      s7_ram_counts[w] = ones(rd_row[w].bitmap);
    end
  end

  always_comb begin
    for (int h = 0; h < HOPS; h++) begin
      s7_match[h] = wr_en_r[h] && (wr_r[h].set == i_s7.hash.sk_set);
    end
  end

  // the oldest hop is applied first, so the youngest match wins
  always_comb begin
    s8_row_nxt = rd_row;
    s8_counts_nxt = s7_ram_counts;
    for (int h = HOPS - 1; h >= 0; h--) begin
      if (s7_match[h]) begin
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
  assign s8_match_nxt = match(s8_row_nxt, i_s7.ctx.epoch, i_s7.hash.fp, s8_overdue_nxt);
  assign s7_load = i_s7.valid && i_s7.sk_read;

  always_ff @(posedge i_clk) begin
    if (s7_load) begin
      s8_row_r <= s8_row_nxt;
      s8_counts_r <= s8_counts_nxt;
      s8_overdue_r <= s8_overdue_nxt;
      s8_bit_mask_r <= s8_bit_mask_nxt;
      s8_sw_count_r <= s8_sw_count_nxt;
      s8_match_r <= s8_match_nxt;
    end
  end

  // last hop
  // the forwarded row is matched beside the set compare to keep the compares out of the s8 loop
  assign hop = wr_en_r[0] && (wr_r[0].set == i_s8.hash.sk_set);
  assign row = hop ? wr_r[0].row : s8_row_r;
  assign counts = hop ? wr_r[0].counts : s8_counts_r;
  assign hop_match = match(wr_r[0].row, i_s8.ctx.epoch, i_s8.hash.fp, s8_overdue_r);
  assign matched = hop ? hop_match : s8_match_r;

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

  // a header spares a held reported way, and way 1 replaces way 0 only with strictly fewer ones
  assign hit_any  = |hit;
  assign hdr_item = i_s8.ctx.kind == ITEM_HDR;
  always_comb begin
    if (hit_any) begin
      way = hit[1];
    end else if (!held[0]) begin
      way = 1'b0;
    end else if (!held[1]) begin
      way = 1'b1;
    end else if (hdr_item && (^held_reported)) begin
      way = held_reported[0];
    end else begin
      way = counts[1] < counts[0];
    end
  end

  assign slot = row[way];
  assign slot_count = counts[way];

  always_comb begin
    freed_slot = slot;
    freed_slot.valid = 1'b0;
  end

  // header update
  assign hdr_active = i_s8.valid && hdr_item && !i_s8_listed;
  assign bit_seen = way_bit_seen[way];
  assign hdr_count = hit_any ? slot_count + CNT_W'(!bit_seen) : CNT_W'(1);
  assign hdr_bitmap = hit_any ? (slot.bitmap | s8_bit_mask_r) : s8_bit_mask_r;

  // A held way with more than a few ones is replaced only once admitted misses have spent its
  // credit, so passing sources do not reset a source that is still counting, and a source that
  // has stopped sending does not keep its way for the rest of the window.
  always_comb begin
    for (int w = 0; w < SK_WAYS; w++) begin
      way_replaceable[w] = !held[w] || (counts[w] <= CNT_W'(SK_REPLACE_ONES)) ||
          (row[w].credit == '0);
    end
  end

  assign tracked = hit_any || (i_s8.hash.admit && !(&held_reported) && way_replaceable[way]);
  assign spare = i_s8.counted && !hit_any && i_s8.hash.admit && !(&held_reported) &&
      !way_replaceable[way];
  assign reported_hit = hit_any && slot.reported;
  assign crossing = tracked && !reported_hit && (hdr_count >= i_s8_threshold);

  always_comb begin
    hdr_slot.valid = 1'b1;
    hdr_slot.reported = crossing && !i_s8_can_insert;
    hdr_slot.credit = SK_CREDIT_W'(SK_CREDIT_MAX);
    hdr_slot.stamp = i_s8.ctx.epoch;
    hdr_slot.fp = i_s8.hash.fp;
    hdr_slot.bitmap = hdr_bitmap;
  end

  // software slot
  always_comb begin
    sw_slot.valid = 1'b1;
    sw_slot.reported = 1'b0;
    sw_slot.credit = SK_CREDIT_W'(SK_CREDIT_MAX);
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
        if (spare) begin
          wr_en_nxt = 1'b1;
          wr_nxt.row[way].credit = slot.credit - 1'b1;
        end
      end else if (crossing) begin
        outcome = SK_CROSSING;
        insert_req = 1'b1;
        if (i_s8_can_insert) begin
          wr_en_nxt = slot.valid;
          wr_nxt.row[way] = freed_slot;
        end else begin
          wr_en_nxt = 1'b1;
          wr_nxt.row[way] = hdr_slot;
          wr_nxt.counts[way] = hdr_count;
        end
      end else begin
        outcome = SK_COUNTED;
        wr_en_nxt = !(hit_any && bit_seen);
        wr_nxt.row[way] = hdr_slot;
        wr_nxt.counts[way] = hdr_count;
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

  assign s5_read = i_s5.valid && i_s5.sk_read;
  assign s7_read = i_s7.valid && i_s7.sk_read;
  assign s8_sw = i_s8.valid && (i_s8.ctx.kind == ITEM_SW);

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

  // a spared way loses one credit and nothing else
  a_spare_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_active && spare |-> wr_en_nxt && (wr_nxt.row[way].credit == slot.credit - 1'b1) &&
        (wr_nxt.row[way].bitmap == slot.bitmap) && (wr_nxt.row[way].fp == slot.fp) &&
        (wr_nxt.row[way].stamp == slot.stamp) && (slot.credit != '0));

  a_sw_done_sketch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s9_sw_done |-> $past(s8_sw));
`endif

endmodule
