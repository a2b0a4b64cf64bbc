module shm_bl
  import shm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // sketch fields of items and commands are unused
    input  item_t                        i_s3,
    input  item_t                        i_s4,
    input  item_t                        i_s5,
    input  item_t                        i_s6,
    input  item_t                        i_s7,
    input  item_t                        i_s8,
    input  logic     [BLOCK_MS_BITS-1:0] i_s8_block_ms,
    input  sw_cmd_t                      i_sw_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [  BSALT_GEN_W-1:0] i_bsalt_gen,
    output logic                         o_s4_listed,
    output logic                         o_s8_listed,
    output logic                         o_s8_can_insert,
    input  logic                         i_s8_insert_req,
    input  logic                         i_s8_retry,
    output logic                         o_s8_insert_done,
    output record_t  [RECS_PER_ITEM-1:0] o_s9_rec,
    output logic     [RECS_PER_ITEM-1:0] o_s9_rec_valid,
    output logic                         o_s9_sw_done,
    output sw_resp_t                     o_s9_sw_resp,
    output logic     [     BL_OCC_W-1:0] o_occupancy,
    output logic                         o_s8_hdr_store,
    output logic                         o_s8_sw_store
);

  localparam int OCC_W = $bits(o_occupancy);
  localparam int ENTRIES = BL_SETS * BL_WAYS;
  localparam int REC_SET_W = 16;
  localparam int CANDIDATES = BL_WAYS + 1;
  localparam int TAIL = BL_WAYS;
  localparam int SLOT_W = $clog2(CANDIDATES + 1);
  localparam int REC_IDX_W = $clog2(RECS_PER_ITEM);
  localparam int WAY_COUNT_W = $clog2(BL_WAYS + 1);

  typedef logic [BL_WAYS-1:0] way_mask_t;
  typedef logic [BL_SET_W-1:0] bl_set_t;
  typedef logic [WAY_COUNT_W-1:0] way_count_t;

  function automatic logic is_bl_op(sw_op_e op);
    return (op == OP_BL_INSERT) || (op == OP_BL_DELETE) || (op == OP_BL_READ);
  endfunction

  // items that carry a row from s4 to s8
  /* verilator lint_off UNUSEDSIGNAL */  // only the valid bit and the class fields decide
  function automatic logic reads_row(item_t item, sw_op_e op);
    logic reads;
    case (item.ctx.kind)
      ITEM_HDR:  reads = 1'b1;
      ITEM_SCAN: reads = item.ctx.scan_bl;
      ITEM_SW:   reads = is_bl_op(op);
      default:   reads = 1'b0;
    endcase
    return item.valid && reads;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bl_row_t forward(bl_row_t row, bl_set_t set, logic wr_en, bl_set_t wr_set,
                                      bl_row_t wr_row);
    return (wr_en && (wr_set == set)) ? wr_row : row;
  endfunction

  function automatic logic row_has_live_key(bl_row_t row, logic [KEY_BITS-1:0] key,
                                            logic [MS_BITS-1:0] now);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < BL_WAYS; w++) begin
      hit |= row[w].valid && (row[w].key == key) && expiry_live(row[w].expiry, now);
    end
    return hit;
  endfunction

  // The flag is formed on each row that the forwarding can pick, so the set compares only select
  // it and stay off the key and expiry compares of the s4 lookup.
  function automatic logic forwarded_listed(bl_row_t rd_row, bl_set_t set, logic s10_wr,
                                            bl_set_t s10_set, bl_row_t s10_row, logic s9_wr,
                                            bl_set_t s9_set, bl_row_t s9_row,
                                            logic [KEY_BITS-1:0] key, logic [MS_BITS-1:0] now);
    if (s9_wr && (s9_set == set)) begin
      return row_has_live_key(s9_row, key, now);
    end
    if (s10_wr && (s10_set == set)) begin
      return row_has_live_key(s10_row, key, now);
    end
    return row_has_live_key(rd_row, key, now);
  endfunction

  function automatic way_mask_t lowest_way(way_mask_t mask);
    return mask & (~mask + way_mask_t'(1));
  endfunction

  function automatic logic [BL_WAY_W-1:0] way_index(way_mask_t onehot);
    logic [BL_WAY_W-1:0] index;
    index = '0;
    for (int w = 0; w < BL_WAYS; w++) begin
      if (onehot[w]) begin
        index |= BL_WAY_W'(w);
      end
    end
    return index;
  endfunction

  function automatic way_count_t way_count(way_mask_t mask);
    way_count_t count;
    count = '0;
    for (int w = 0; w < BL_WAYS; w++) begin
      count += way_count_t'(mask[w]);
    end
    return count;
  endfunction

  bl_row_t ram_rd_data;
  logic ram_rd_en;
  logic ram_wr_en;
  bl_row_t other_rd_data;
  logic other_rd_en;

  logic s9_wr_nxt;
  logic s9_wr_r;
  bl_set_t s9_set_r;
  bl_row_t s9_row_r;
  logic s10_wr_r;
  bl_set_t s10_set_r;
  bl_row_t s10_row_r;

  logic s4_reads;
  logic s5_reads;
  logic s6_reads;
  logic s7_reads;
  bl_row_t s4_row;
  bl_row_t s5_row_nxt;
  bl_row_t s6_row_nxt;
  bl_row_t s7_row_nxt;
  bl_row_t s8_row_nxt;
  bl_row_t s5_row_r;
  bl_row_t s6_row_r;
  bl_row_t s7_row_r;
  bl_row_t s8_row_r;

  logic s3_hdr;
  logic s4_hdr;
  logic s5_hdr;
  logic s6_hdr;
  logic s7_hdr;
  bl_row_t s4_other_row;
  logic s4_key_listed;
  logic s4_other_listed;
  bl_row_t s5_other_nxt;
  bl_row_t s6_other_nxt;
  bl_row_t s7_other_nxt;
  bl_row_t s8_other_nxt;
  bl_row_t s5_other_r;
  bl_row_t s6_other_r;
  bl_row_t s7_other_r;
  bl_row_t s8_other_r;

  // blacklist table
  // both enables are held off in reset, because the item and write flops keep their power-up
  // values until the first reset edge
  assign ram_rd_en = i_rst_n && reads_row(i_s3, i_sw_cmd.op);
  assign ram_wr_en = i_rst_n && s9_wr_r;

  shm_ram_1r1w #(
      .DEPTH        (BL_SETS),
      .WIDTH        (BL_ROW_W),
      .LIVE_IN_FLOPS(1'b1)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rd_en    (ram_rd_en),
      .i_rd_addr  (i_s3.hash.bl_set),
      .i_rd_access(1'b1),
      .o_rd_data  (ram_rd_data),
      .i_wr_en    (ram_wr_en),
      .i_wr_addr  (s9_set_r),
      .i_wr_data  (s9_row_r)
  );

  // copy for the other key
  // it takes exactly the writes of u_ram, so both copies hold the same rows and the other row
  // obeys the same forwarding. only headers read it.
  assign s3_hdr = i_s3.valid && (i_s3.ctx.kind == ITEM_HDR);
  assign other_rd_en = i_rst_n && s3_hdr;

  shm_ram_1r1w #(
      .DEPTH        (BL_SETS),
      .WIDTH        (BL_ROW_W),
      .LIVE_IN_FLOPS(1'b1)
  ) u_ram_other (
      .i_clk      (i_clk),
      .i_rd_en    (other_rd_en),
      .i_rd_addr  (i_s3.hash.bl_other_set),
      .i_rd_access(1'b1),
      .o_rd_data  (other_rd_data),
      .i_wr_en    (ram_wr_en),
      .i_wr_addr  (s9_set_r),
      .i_wr_data  (s9_row_r)
  );

  // forwarding distances
  // the s3 read in cycle c sees writes issued up to c-1, which are those of items seven or more
  // ahead. the items six and five ahead are at s10 and s9 when the row arrives at s4. the items
  // four, three and two ahead pass s9 while this item moves s5 to s6, s6 to s7 and s7 to s8, and
  // the item one ahead is at s9 while this item is at s8.
  assign s4_row = forward(
      forward(
          ram_rd_data, i_s4.hash.bl_set, s10_wr_r, s10_set_r, s10_row_r
      ),
      i_s4.hash.bl_set,
      s9_wr_r,
      s9_set_r,
      s9_row_r
  );

  assign s4_other_row = forward(
      forward(
          other_rd_data, i_s4.hash.bl_other_set, s10_wr_r, s10_set_r, s10_row_r
      ),
      i_s4.hash.bl_other_set,
      s9_wr_r,
      s9_set_r,
      s9_row_r
  );

  assign s4_hdr = i_s4.valid && (i_s4.ctx.kind == ITEM_HDR);
  assign s4_key_listed = forwarded_listed(
      ram_rd_data, i_s4.hash.bl_set, s10_wr_r, s10_set_r, s10_row_r, s9_wr_r, s9_set_r, s9_row_r,
      i_s4.key, i_s4.ctx.ms
  );
  assign s4_other_listed = forwarded_listed(
      other_rd_data, i_s4.hash.bl_other_set, s10_wr_r, s10_set_r, s10_row_r, s9_wr_r, s9_set_r,
      s9_row_r, i_s4.other_key, i_s4.ctx.ms
  );
  assign o_s4_listed = s4_hdr && (s4_key_listed || s4_other_listed);

  // carried rows
  assign s4_reads = reads_row(i_s4, i_sw_cmd.op);
  assign s5_reads = reads_row(i_s5, i_sw_cmd.op);
  assign s6_reads = reads_row(i_s6, i_sw_cmd.op);
  assign s7_reads = reads_row(i_s7, i_sw_cmd.op);

  assign s5_row_nxt = s4_row;
  assign s6_row_nxt = forward(s5_row_r, i_s5.hash.bl_set, s9_wr_r, s9_set_r, s9_row_r);
  assign s7_row_nxt = forward(s6_row_r, i_s6.hash.bl_set, s9_wr_r, s9_set_r, s9_row_r);
  assign s8_row_nxt = forward(s7_row_r, i_s7.hash.bl_set, s9_wr_r, s9_set_r, s9_row_r);

  always_ff @(posedge i_clk) begin
    if (s4_reads) begin
      s5_row_r <= s5_row_nxt;
    end
    if (s5_reads) begin
      s6_row_r <= s6_row_nxt;
    end
    if (s6_reads) begin
      s7_row_r <= s7_row_nxt;
    end
    if (s7_reads) begin
      s8_row_r <= s8_row_nxt;
    end
  end

  // carried other rows, headers only
  assign s5_hdr = i_s5.valid && (i_s5.ctx.kind == ITEM_HDR);
  assign s6_hdr = i_s6.valid && (i_s6.ctx.kind == ITEM_HDR);
  assign s7_hdr = i_s7.valid && (i_s7.ctx.kind == ITEM_HDR);

  assign s5_other_nxt = s4_other_row;
  assign s6_other_nxt = forward(s5_other_r, i_s5.hash.bl_other_set, s9_wr_r, s9_set_r, s9_row_r);
  assign s7_other_nxt = forward(s6_other_r, i_s6.hash.bl_other_set, s9_wr_r, s9_set_r, s9_row_r);
  assign s8_other_nxt = forward(s7_other_r, i_s7.hash.bl_other_set, s9_wr_r, s9_set_r, s9_row_r);

  always_ff @(posedge i_clk) begin
    if (s4_hdr) begin
      s5_other_r <= s5_other_nxt;
    end
    if (s5_hdr) begin
      s6_other_r <= s6_other_nxt;
    end
    if (s6_hdr) begin
      s7_other_r <= s7_other_nxt;
    end
    if (s7_hdr) begin
      s8_other_r <= s8_other_nxt;
    end
  end

  // s8 item class
  logic s8_hdr;
  logic s8_sw_insert;
  logic s8_sw_delete;
  logic s8_sw_read;
  logic s8_scan;
  logic s8_init;

  assign s8_hdr = i_s8.valid && (i_s8.ctx.kind == ITEM_HDR);
  assign s8_sw_insert = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) && (i_sw_cmd.op == OP_BL_INSERT);
  assign s8_sw_delete = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) && (i_sw_cmd.op == OP_BL_DELETE);
  assign s8_sw_read = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) && (i_sw_cmd.op == OP_BL_READ);
  assign s8_scan = i_s8.valid && (i_s8.ctx.kind == ITEM_SCAN) && i_s8.ctx.scan_bl;
  assign s8_init = i_s8.valid && (i_s8.ctx.kind == ITEM_INIT) && i_s8.ctx.scan_bl;

  // exact row at s8
  // the compares run on the carried row and on the s9 row side by side and only the flags are
  // selected afterwards, to keep the key and expiry compares out of the s9 loop.
  way_mask_t carried_valid;
  way_mask_t carried_key;
  way_mask_t carried_live;
  way_mask_t forward_valid;
  way_mask_t forward_key;
  way_mask_t forward_live;
  logic s8_forward;
  way_mask_t way_valid;
  way_mask_t way_key;
  way_mask_t way_live;
  bl_row_t s8_row;

  always_comb begin
    for (int w = 0; w < BL_WAYS; w++) begin
      carried_valid[w] = s8_row_r[w].valid;
      carried_key[w]   = s8_row_r[w].key == i_s8.key;
      carried_live[w]  = expiry_live(s8_row_r[w].expiry, i_s8.ctx.ms);
      forward_valid[w] = s9_row_r[w].valid;
      forward_key[w]   = s9_row_r[w].key == i_s8.key;
      forward_live[w]  = expiry_live(s9_row_r[w].expiry, i_s8.ctx.ms);
    end
  end

  assign s8_forward = s9_wr_r && (s9_set_r == i_s8.hash.bl_set);
  assign way_valid = s8_forward ? forward_valid : carried_valid;
  assign way_key = s8_forward ? forward_key : carried_key;
  assign way_live = s8_forward ? forward_live : carried_live;
  assign s8_row = s8_forward ? s9_row_r : s8_row_r;

  // way classes
  way_mask_t key_ways;
  way_mask_t key_live_ways;
  way_mask_t key_expired_ways;
  way_mask_t free_ways;
  way_mask_t expired_ways;
  logic key_found;
  logic key_listed;
  logic key_expired;
  logic any_free;
  logic any_expired;

  assign key_ways = way_valid & way_key;
  assign key_live_ways = key_ways & way_live;
  assign key_expired_ways = key_ways & ~way_live;
  assign free_ways = ~way_valid;
  assign expired_ways = way_valid & ~way_live;
  assign key_found = |key_ways;
  assign key_listed = |key_live_ways;
  assign key_expired = |key_expired_ways;
  assign any_free = |free_ways;
  assign any_expired = |expired_ways;

  // other key at s8
  // the other key only lists the header and never takes a decision or a write. its hit flags are
  // formed on both rows before the select, as for the key.
  way_mask_t carried_other_hit;
  way_mask_t forward_other_hit;
  logic other_forward;
  logic other_listed;

  always_comb begin
    for (int w = 0; w < BL_WAYS; w++) begin
      carried_other_hit[w] = s8_other_r[w].valid && (s8_other_r[w].key == i_s8.other_key) &&
          expiry_live(s8_other_r[w].expiry, i_s8.ctx.ms);
      forward_other_hit[w] = forward_valid[w] && (s9_row_r[w].key == i_s8.other_key) &&
          forward_live[w];
    end
  end

  assign other_forward = s9_wr_r && (s9_set_r == i_s8.hash.bl_other_set);
  assign other_listed  = other_forward ? (|forward_other_hit) : (|carried_other_hit);

  // insert decision
  logic gen_current;
  logic can_store;
  way_mask_t target_way;
  logic target_release;
  logic hdr_insert;
  logic insert_try;
  logic insert_ok;
  logic insert_refused;
  logic overflow_rec;
  logic [31:0] duration;
  logic [31:0] new_expiry;

  assign gen_current = i_s8.ctx.bsalt_gen == i_bsalt_gen;
  assign can_store   = gen_current && !key_listed && (key_expired || any_free || any_expired);

  always_comb begin
    if (key_expired) begin
      target_way = key_expired_ways;
    end else if (any_free) begin
      target_way = lowest_way(free_ways);
    end else begin
      target_way = lowest_way(expired_ways);
    end
  end

  assign target_release = key_expired || !any_free;

  assign o_s8_listed = s8_hdr && (key_listed || other_listed);
  assign o_s8_can_insert = s8_hdr && can_store;
  assign hdr_insert = s8_hdr && i_s8_insert_req;
  assign o_s8_insert_done = hdr_insert && can_store;

  assign insert_try = hdr_insert || s8_sw_insert;
  assign insert_ok = insert_try && can_store;
  assign insert_refused = insert_try && !can_store && !(gen_current && key_listed);

  // a refused retry from a reported slot stays quiet
  assign overflow_rec = insert_refused && !(s8_hdr && i_s8_retry);

  assign duration = (s8_sw_insert && (i_sw_cmd.arg != '0)) ? i_sw_cmd.arg : i_s8_block_ms;
  assign new_expiry = i_s8.ctx.ms + duration;

  // releases
  way_mask_t clear_ways;
  way_mask_t release_ways;
  logic [3:0] release_cause;

  assign clear_ways   = (s8_sw_delete ? key_ways : '0) | (s8_scan ? expired_ways : '0);
  assign release_ways = clear_ways | ((insert_ok && target_release) ? target_way : '0);

  always_comb begin
    if (s8_scan) begin
      release_cause = CAUSE_REL_EXPIRY;
    end else if (s8_sw_delete) begin
      release_cause = CAUSE_REL_DELETE;
    end else if (key_expired) begin
      release_cause = CAUSE_REL_REFRESH;
    end else begin
      release_cause = CAUSE_REL_REPLACE;
    end
  end

  // new row
  bl_row_t insert_row;
  bl_row_t clear_row;
  bl_row_t row_nxt;

  always_comb begin
    insert_row = s8_row;
    clear_row  = s8_row;
    for (int w = 0; w < BL_WAYS; w++) begin
      if (target_way[w]) begin
        insert_row[w].valid = 1'b1;
        insert_row[w].key = i_s8.key;
        insert_row[w].expiry = new_expiry;
      end
      if (clear_ways[w]) begin
        clear_row[w] = '0;
      end
    end
  end

  always_comb begin
    if (s8_init) begin
      row_nxt = '0;
    end else if (insert_ok) begin
      row_nxt = insert_row;
    end else begin
      row_nxt = clear_row;
    end
  end

  assign s9_wr_nxt = s8_init || insert_ok || (|clear_ways);

  // records
  record_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;
  record_t [RECS_PER_ITEM-1:0] rec_nxt;
  logic [RECS_PER_ITEM-1:0] rec_valid_nxt;
  logic [SLOT_W-1:0] slot;

  always_comb begin
    for (int w = 0; w < BL_WAYS; w++) begin
      candidate[w] = '0;
      candidate[w].kind = REC_RELEASE;
      candidate[w].cause = release_cause;
      candidate[w].way = BL_WAY_W'(w);
      candidate[w].set = REC_SET_W'(i_s8.hash.bl_set);
      candidate[w].key = s8_row[w].key;
      candidate[w].expiry = s8_row[w].expiry;
      candidate_valid[w] = release_ways[w];
    end

    candidate[TAIL] = '0;
    candidate[TAIL].set = REC_SET_W'(i_s8.hash.bl_set);
    candidate[TAIL].key = i_s8.key;
    candidate[TAIL].expiry = new_expiry;
    if (insert_ok) begin
      candidate[TAIL].kind = REC_INSERT;
      candidate[TAIL].way  = way_index(target_way);
      if (s8_sw_insert) begin
        candidate[TAIL].cause = CAUSE_INS_SOFTWARE;
      end else if (i_s8_retry) begin
        candidate[TAIL].cause = CAUSE_INS_RETRY;
      end else begin
        candidate[TAIL].cause = CAUSE_INS_CROSSING;
      end
    end else begin
      candidate[TAIL].kind  = REC_OVERFLOW;
      candidate[TAIL].cause = gen_current ? CAUSE_OVF_FULL : CAUSE_OVF_STALE;
    end
    candidate_valid[TAIL] = insert_ok || overflow_rec;
  end

  // pack from slot 0 in record order
  always_comb begin
    rec_nxt = '0;
    rec_valid_nxt = '0;
    slot = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (candidate_valid[c] && (slot < SLOT_W'(RECS_PER_ITEM))) begin
        rec_nxt[slot[REC_IDX_W-1:0]] = candidate[c];
        rec_valid_nxt[slot[REC_IDX_W-1:0]] = 1'b1;
      end
      slot += SLOT_W'(candidate_valid[c]);
    end
  end

  // software result
  logic sw_done_nxt;
  sw_resp_t sw_resp_nxt;
  logic [31:0] key_expiry;

  always_comb begin
    key_expiry = '0;
    for (int w = 0; w < BL_WAYS; w++) begin
      if (key_ways[w]) begin
        key_expiry |= s8_row[w].expiry;
      end
    end
  end

  assign sw_done_nxt = s8_sw_insert || s8_sw_delete || s8_sw_read;

  always_comb begin
    sw_resp_nxt = '0;
    sw_resp_nxt.set = REC_SET_W'(i_s8.hash.bl_set);
    if (s8_sw_insert) begin
      if (!gen_current) begin
        sw_resp_nxt.result = RES_STALE;
      end else if (key_listed) begin
        sw_resp_nxt.result = RES_EXISTS;
        sw_resp_nxt.way = way_index(key_live_ways);
        sw_resp_nxt.expiry = key_expiry;
      end else if (can_store) begin
        sw_resp_nxt.result = RES_OK;
        sw_resp_nxt.way = way_index(target_way);
        sw_resp_nxt.expiry = new_expiry;
      end else begin
        sw_resp_nxt.result = RES_FULL;
      end
    end else if (key_found) begin
      sw_resp_nxt.result = RES_OK;
      sw_resp_nxt.way = way_index(key_ways);
      sw_resp_nxt.expiry = key_expiry;
    end else begin
      sw_resp_nxt.result = RES_NOT_FOUND;
    end
  end

  // occupancy
  logic occupancy_inc;
  way_count_t occupancy_dec;
  logic [OCC_W-1:0] occupancy_nxt;
  logic [OCC_W-1:0] occupancy_r;

  assign occupancy_inc = insert_ok && !key_expired && any_free;
  assign occupancy_dec = way_count(clear_ways);
  assign occupancy_nxt = occupancy_r + OCC_W'(occupancy_inc) - OCC_W'(occupancy_dec);

  // s9 registers
  record_t [RECS_PER_ITEM-1:0] rec_r;
  logic [RECS_PER_ITEM-1:0] rec_valid_r;
  logic sw_done_r;
  sw_resp_t sw_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s9_wr_r <= 1'b0;
      s10_wr_r <= 1'b0;
      rec_valid_r <= '0;
      sw_done_r <= 1'b0;
      occupancy_r <= '0;
    end else begin
      s9_wr_r <= s9_wr_nxt;
      s10_wr_r <= s9_wr_r;
      rec_valid_r <= rec_valid_nxt;
      sw_done_r <= sw_done_nxt;
      occupancy_r <= occupancy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s9_wr_nxt) begin
      s9_set_r <= i_s8.hash.bl_set;
      s9_row_r <= row_nxt;
    end
    if (s9_wr_r) begin
      s10_set_r <= s9_set_r;
      s10_row_r <= s9_row_r;
    end
    if (|rec_valid_nxt) begin
      rec_r <= rec_nxt;
    end
    if (sw_done_nxt) begin
      sw_resp_r <= sw_resp_nxt;
    end
  end

  assign o_s9_rec = rec_r;
  assign o_s9_rec_valid = rec_valid_r;
  assign o_s9_sw_done = sw_done_r;
  assign o_s9_sw_resp = sw_resp_r;
  assign o_occupancy = occupancy_r;

  // store flags
  // the insert request arrives late from the sketch, so shm_cfg applies it to the header flag
  // and the request never passes through this unit on its way to the salt gate.
  assign o_s8_hdr_store = s8_hdr && can_store && !key_expired && any_free;
  assign o_s8_sw_store = s8_sw_insert && can_store && !key_expired && any_free;

`ifndef SYNTHESIS
  logic same_set_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_set_r <= 1'b0;
    end else begin
      same_set_r <= ram_rd_en && other_rd_en && (i_s3.hash.bl_set == i_s3.hash.bl_other_set);
    end
  end

  function automatic logic row_keys_unique(bl_row_t row);
    logic unique_keys;
    unique_keys = 1'b1;
    for (int a = 0; a < BL_WAYS; a++) begin
      for (int b = a + 1; b < BL_WAYS; b++) begin
        if (row[a].valid && row[b].valid && (row[a].key == row[b].key)) begin
          unique_keys = 1'b0;
        end
      end
    end
    return unique_keys;
  endfunction

  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   same_set_r |-> (other_rd_data == ram_rd_data));
  a_row_keys_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s9_wr_r |-> row_keys_unique(s9_row_r));
  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= OCC_W'(ENTRIES));
  a_occupancy_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) OCC_W'(occupancy_dec) <= occupancy_r);
  a_store_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   occupancy_inc |-> occupancy_nxt == occupancy_r + OCC_W'(1));
  a_store_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   occupancy_inc == (o_s8_sw_store || (o_s8_hdr_store && i_s8_insert_req)));

  // the salt write refusal relies on this, because it sees only occupancy and the store flag
  a_insert_seen_by_salt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   insert_ok |-> occupancy_inc || (occupancy_r != '0));
  a_records_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (rec_valid_r & (rec_valid_r + 1'b1)) == '0);
  a_records_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      candidate_valid
  ) <= RECS_PER_ITEM);
  a_insert_done_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_s8_insert_done |-> (s8_hdr && i_s8_insert_req));
  a_insert_req_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_s8_insert_req |-> s8_hdr);
  a_target_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert_ok |-> $onehot(target_way));
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {s9_wr_r, rec_valid_r, sw_done_r, occupancy_r}
  ));
`endif

endmodule
