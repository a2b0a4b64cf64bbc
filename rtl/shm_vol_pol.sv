module shm_vol_pol
  import shm_vol_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // sketch fields of items and commands are unused
    input  item_t                            i_s3,
    input  item_t                            i_s4,
    input  item_t                            i_s5,
    input  item_t                            i_s6,
    input  item_t                            i_s7,
    input  item_t                            i_s8,
    input  costs_t                           i_s8_costs,
    input  logic         [ HOLD_MS_BITS-1:0] i_s8_hold_ms,
    input  logic         [    PROFILE_W-1:0] i_s8_detect_profile,
    input  sw_cmd_t                          i_sw_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [  PSALT_GEN_W-1:0] i_psalt_gen,
    input  logic                             i_s8_cross,
    input  logic         [      COUNT_W-1:0] i_s9_estimate,
    output logic                             o_s4_listed,
    output logic                             o_s8_listed,
    output pol_outcome_e                     o_s8_outcome,
    output logic         [    PROFILE_W-1:0] o_s8_profile,
    output logic                             o_s8_exceed,
    output record_t      [RECS_PER_ITEM-1:0] o_s9_rec,
    output logic         [RECS_PER_ITEM-1:0] o_s9_rec_valid,
    output logic                             o_s9_sw_done,
    output pol_resp_t                        o_s9_sw_resp,
    output logic         [    POL_OCC_W-1:0] o_occupancy,
    output logic                             o_s8_store,
    output logic                             o_s9_refuse,
    output logic                             o_s9_bucket_write,
    output logic                             o_s9_write
);

  localparam int WAY_COUNT_W = $clog2(POL_WAYS + 1);

  typedef logic [POL_SET_W-1:0] pol_set_t;
  typedef pol_entry_t [POL_WAYS-1:0] ways_t;

  if (POL_SETS > CMS_DEPTH) begin : g_size_check
    $error("shm_vol_pol needs the initialization sweep to cover every policer set");
  end

  function automatic logic is_pol_op(sw_op_e op);
    return (op == OP_POL_INSERT) || (op == OP_POL_DELETE) || (op == OP_POL_READ);
  endfunction

  // items that carry a row from s4 to s8
  /* verilator lint_off UNUSEDSIGNAL */  // only the valid bit and the class fields decide
  function automatic logic reads_row(item_t item, sw_op_e op);
    logic reads;
    case (item.ctx.kind)
      ITEM_HDR:  reads = 1'b1;
      ITEM_SCAN: reads = item.ctx.scan_pol;
      ITEM_SW:   reads = is_pol_op(op);
      default:   reads = 1'b0;
    endcase
    return item.valid && reads;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic pol_row_t forward(pol_row_t row, pol_set_t set, logic wr_en, pol_set_t wr_set,
                                       pol_row_t wr_row);
    return (wr_en && (wr_set == set)) ? wr_row : row;
  endfunction

  function automatic logic has_live_key(ways_t ways, logic [KEY_W-1:0] key,
                                        logic [MS_BITS-1:0] now);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < POL_WAYS; w++) begin
      hit |= entry_live(ways[w], now) && (ways[w].key == key);
    end
    return hit;
  endfunction

  // The flag is formed on each row that the forwarding can pick, so the set compares only select
  // it and stay off the key and expiry compares of the s4 lookup.
  function automatic logic forwarded_listed(ways_t rd_ways, pol_set_t set, logic s10_wr,
                                            pol_set_t s10_set, ways_t s10_ways, logic s9_wr,
                                            pol_set_t s9_set, ways_t s9_ways,
                                            logic [KEY_W-1:0] key, logic [MS_BITS-1:0] now);
    if (s9_wr && (s9_set == set)) begin
      return has_live_key(s9_ways, key, now);
    end
    if (s10_wr && (s10_set == set)) begin
      return has_live_key(s10_ways, key, now);
    end
    return has_live_key(rd_ways, key, now);
  endfunction

  pol_row_t ram_rd_data;
  logic ram_rd_en;
  logic ram_wr_en;

  logic s9_wr_nxt;
  logic s9_wr_r;
  pol_set_t s9_set_r;
  pol_row_t s9_row_r;
  logic s10_wr_r;
  pol_set_t s10_set_r;
  pol_row_t s10_row_r;

  // policer table
  // the stage and s9 flops hold power-up values until the first reset edge, so reset gates both
  // enables
  assign ram_rd_en = i_rst_n && reads_row(i_s3, i_sw_cmd.op);
  assign ram_wr_en = i_rst_n && s9_wr_r;

  shm_ram_1r1w #(
      .DEPTH        (POL_SETS),
      .WIDTH        (POL_ROW_W),
      .LIVE_IN_FLOPS(1'b1)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rd_en    (ram_rd_en),
      .i_rd_addr  (i_s3.hash.pol_set),
      .i_rd_access(1'b1),
      .o_rd_data  (ram_rd_data),
      .i_wr_en    (ram_wr_en),
      .i_wr_addr  (s9_set_r),
      .i_wr_data  (s9_row_r)
  );

  // forwarding distances
  // a read issued at s3 in cycle c misses the writes issued in cycle c and later, so the row
  // lacks the items up to six ahead. when it arrives at s4 the items six and five ahead sit in
  // the s10 and s9 write registers. each later step takes the s9 register once more (items four,
  // three and two ahead), and s8 selects the decision of the item one ahead.
  pol_row_t s4_row;
  logic s4_hdr;

  assign s4_row = forward(
      forward(
          ram_rd_data, i_s4.hash.pol_set, s10_wr_r, s10_set_r, s10_row_r
      ),
      i_s4.hash.pol_set,
      s9_wr_r,
      s9_set_r,
      s9_row_r
  );

  assign s4_hdr = i_s4.valid && (i_s4.ctx.kind == ITEM_HDR);
  assign o_s4_listed = s4_hdr && forwarded_listed(
      ram_rd_data.way, i_s4.hash.pol_set, s10_wr_r, s10_set_r, s10_row_r.way, s9_wr_r, s9_set_r,
      s9_row_r.way, i_s4.key, i_s4.ctx.ms
  );

  // carried rows
  logic s4_reads;
  logic s5_reads;
  logic s6_reads;
  logic s7_reads;
  pol_row_t s5_row_r;
  pol_row_t s6_row_r;
  pol_row_t s7_row_r;
  pol_row_t s8_row_r;

  assign s4_reads = reads_row(i_s4, i_sw_cmd.op);
  assign s5_reads = reads_row(i_s5, i_sw_cmd.op);
  assign s6_reads = reads_row(i_s6, i_sw_cmd.op);
  assign s7_reads = reads_row(i_s7, i_sw_cmd.op);

  always_ff @(posedge i_clk) begin
    if (s4_reads) begin
      s5_row_r <= s4_row;
    end
    if (s5_reads) begin
      s6_row_r <= forward(s5_row_r, i_s5.hash.pol_set, s9_wr_r, s9_set_r, s9_row_r);
    end
    if (s6_reads) begin
      s7_row_r <= forward(s6_row_r, i_s6.hash.pol_set, s9_wr_r, s9_set_r, s9_row_r);
    end
    if (s7_reads) begin
      s8_row_r <= forward(s7_row_r, i_s7.hash.pol_set, s9_wr_r, s9_set_r, s9_row_r);
    end
  end

  // s8 decision
  logic s8_same_set_r;
  logic s8_forward;
  pol_row_t row_nxt;
  record_t [RECS_PER_ITEM-1:0] rec_nxt;
  logic [RECS_PER_ITEM-1:0] rec_valid_nxt;
  logic [RECS_PER_ITEM-1:0] rec_estimate_nxt;
  logic sw_done_nxt;
  pol_resp_t sw_resp_nxt;
  logic occupancy_inc;
  logic [WAY_COUNT_W-1:0] occupancy_dec;
  logic refuse_nxt;
  logic bucket_write_nxt;

  // the set of the item one ahead is compared at s7, which keeps the compare out of the s8 loop
  always_ff @(posedge i_clk) begin
    if (s7_reads) begin
      s8_same_set_r <= i_s8.hash.pol_set == i_s7.hash.pol_set;
    end
  end

  assign s8_forward = s9_wr_r && s8_same_set_r;

  shm_vol_pol_decide u_decide (
      .i_item          (i_s8),
      .i_sw_cmd        (i_sw_cmd),
      .i_carried_row   (s8_row_r),
      .i_forward_row   (s9_row_r),
      .i_forward       (s8_forward),
      .i_costs         (i_s8_costs),
      .i_hold_ms       (i_s8_hold_ms),
      .i_detect_profile(i_s8_detect_profile),
      .i_psalt_gen     (i_psalt_gen),
      .i_cross         (i_s8_cross),
      .o_listed        (o_s8_listed),
      .o_outcome       (o_s8_outcome),
      .o_exceed        (o_s8_exceed),
      .o_profile       (o_s8_profile),
      .o_write         (s9_wr_nxt),
      .o_row           (row_nxt),
      .o_rec           (rec_nxt),
      .o_rec_valid     (rec_valid_nxt),
      .o_rec_estimate  (rec_estimate_nxt),
      .o_sw_done       (sw_done_nxt),
      .o_sw_resp       (sw_resp_nxt),
      .o_store         (o_s8_store),
      .o_occupancy_inc (occupancy_inc),
      .o_occupancy_dec (occupancy_dec),
      .o_refuse        (refuse_nxt),
      .o_bucket_write  (bucket_write_nxt)
  );

  // occupancy
  logic [POL_OCC_W-1:0] occupancy_nxt;
  logic [POL_OCC_W-1:0] occupancy_r;

  assign occupancy_nxt = occupancy_r + POL_OCC_W'(occupancy_inc) - POL_OCC_W'(occupancy_dec);

  // s9 registers
  record_t [RECS_PER_ITEM-1:0] rec_r;
  logic [RECS_PER_ITEM-1:0] rec_valid_r;
  logic [RECS_PER_ITEM-1:0] rec_estimate_r;
  logic sw_done_r;
  pol_resp_t sw_resp_r;
  logic refuse_r;
  logic bucket_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s9_wr_r <= 1'b0;
      s10_wr_r <= 1'b0;
      rec_valid_r <= '0;
      sw_done_r <= 1'b0;
      refuse_r <= 1'b0;
      bucket_write_r <= 1'b0;
      occupancy_r <= '0;
    end else begin
      s9_wr_r <= s9_wr_nxt;
      s10_wr_r <= s9_wr_r;
      rec_valid_r <= rec_valid_nxt;
      sw_done_r <= sw_done_nxt;
      refuse_r <= refuse_nxt;
      bucket_write_r <= bucket_write_nxt;
      occupancy_r <= occupancy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s9_wr_nxt) begin
      s9_set_r <= i_s8.hash.pol_set;
      s9_row_r <= row_nxt;
    end
    if (s9_wr_r) begin
      s10_set_r <= s9_set_r;
      s10_row_r <= s9_row_r;
    end
    if (|rec_valid_nxt) begin
      rec_r <= rec_nxt;
      rec_estimate_r <= rec_estimate_nxt;
    end
    if (sw_done_nxt) begin
      sw_resp_r <= sw_resp_nxt;
    end
  end

  // the estimate of a header arrives from the sketch at s9
  always_comb begin
    o_s9_rec = rec_r;
    for (int i = 0; i < RECS_PER_ITEM; i++) begin
      if (rec_estimate_r[i]) begin
        o_s9_rec[i].value = 32'(i_s9_estimate);
      end
    end
  end

  assign o_s9_rec_valid = rec_valid_r;
  assign o_s9_sw_done = sw_done_r;
  assign o_s9_sw_resp = sw_resp_r;
  assign o_occupancy = occupancy_r;
  assign o_s9_refuse = refuse_r;
  assign o_s9_bucket_write = bucket_write_r;
  assign o_s9_write = s9_wr_r;

`ifndef SYNTHESIS
  function automatic logic keys_unique(ways_t ways);
    logic unique_keys;
    unique_keys = 1'b1;
    for (int a = 0; a < POL_WAYS; a++) begin
      for (int b = a + 1; b < POL_WAYS; b++) begin
        if (ways[a].valid && ways[b].valid && (ways[a].key == ways[b].key)) begin
          unique_keys = 1'b0;
        end
      end
    end
    return unique_keys;
  endfunction

  function automatic logic tats_equal(ways_t old_ways, ways_t new_ways);
    logic same;
    same = 1'b1;
    for (int w = 0; w < POL_WAYS; w++) begin
      same &= old_ways[w].tat == new_ways[w].tat;
    end
    return same;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // only the valid bit and the class fields decide
  function automatic logic pol_sw_change(item_t item, sw_op_e op);
    return item.valid && (item.ctx.kind == ITEM_SW) &&
        ((op == OP_POL_INSERT) || (op == OP_POL_DELETE));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // early lookup of each header, carried to s8 with the software ops that could undo it
  logic s4_change_ahead;
  logic [8:5] early_listed_r;
  logic [8:5] change_ahead_r;

  assign s4_change_ahead = pol_sw_change(
      i_s5, i_sw_cmd.op
  ) || pol_sw_change(
      i_s6, i_sw_cmd.op
  ) || pol_sw_change(
      i_s7, i_sw_cmd.op
  ) || pol_sw_change(
      i_s8, i_sw_cmd.op
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_listed_r <= '0;
      change_ahead_r <= '0;
    end else begin
      early_listed_r <= {early_listed_r[7:5], o_s4_listed};
      change_ahead_r <= {change_ahead_r[7:5], s4_change_ahead};
    end
  end

  logic s8_scan_or_init;
  logic s3_scan_or_init;

  assign s3_scan_or_init = i_s3.valid &&
      ((i_s3.ctx.kind == ITEM_SCAN) || (i_s3.ctx.kind == ITEM_INIT));
  assign s8_scan_or_init = i_s8.valid &&
      ((i_s8.ctx.kind == ITEM_SCAN) || (i_s8.ctx.kind == ITEM_INIT));

  logic [8:4] read_r;
  logic s8_uses_row;

  // reads issued at s3, carried with their items and cleared by reset like the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= {read_r[7:4], ram_rd_en};
    end
  end

  assign s8_uses_row = u_decide.is_hdr || u_decide.is_scan || u_decide.is_sw_insert ||
      u_decide.is_sw_delete || u_decide.is_sw_read;

  a_row_keys_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s9_wr_r |-> keys_unique(s9_row_r.way));
  a_listed_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (early_listed_r[8] && !change_ahead_r[8]) |-> o_s8_listed);
  a_exceed_keeps_tat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_s8_outcome == POL_EXCEED) |-> (tats_equal(
      u_decide.row.way, row_nxt.way
  ) && !bucket_write_nxt));
  a_maint_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s3_scan_or_init |-> (i_s3.hash.pol_set == i_s3.ctx.maint_set));
  a_maint_no_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s8_scan_or_init |-> (o_s8_outcome == POL_NONE) && !o_s8_listed);
  if (PROFILES < 2 ** PROFILE_W) begin : g_profile_check
    a_profile_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_s8_listed |-> (int'(o_s8_profile) < PROFILES));
  end
  a_occupancy_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy_r <= POL_OCC_W'(POL_ENTRIES));
  a_occupancy_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   POL_OCC_W'(occupancy_dec) <= occupancy_r);
  a_records_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (rec_valid_r & (rec_valid_r + 1'b1)) == '0);
  a_item_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_s8.valid && (i_s8.ctx.kind != ITEM_SCAN)) |-> $countones(
      rec_valid_nxt
  ) <= 2);
  a_insert_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s8_store |-> $onehot(
      u_decide.target_way
  ));
  a_store_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_s8_store |-> (occupancy_inc || (occupancy_r != '0)));

  // ram enables
  a_read_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r[8] |-> s8_uses_row);
  a_read_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_rd_en |-> i_s3.valid);
  a_write_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_wr_en |-> $past(i_s8.valid));
  a_scan_write_changes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   u_decide.is_scan && s9_wr_nxt |-> (row_nxt != u_decide.row));
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {s9_wr_r, rec_valid_r, sw_done_r, refuse_r, bucket_write_r, occupancy_r}
  ));
`endif

endmodule
