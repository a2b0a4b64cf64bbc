module shm_vol_cms
  import shm_vol_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // items carry fields that other units use
    input  item_t                          i_s4,
    input  item_t                          i_s5,
    input  item_t                          i_s6,
    input  item_t                          i_s7,
    input  item_t                          i_s8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [THRESHOLD_BITS-1:0] i_s7_threshold,
    input  logic                           i_s8_listed,
    /* verilator lint_off UNUSEDSIGNAL */  // only the op decides
    input  sw_cmd_t                        i_sw_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_s8_cross,
    output logic      [       COUNT_W-1:0] o_s9_estimate,
    output logic                           o_s9_sw_done,
    output cms_resp_t                      o_s9_sw_resp,
    output logic                           o_s9_write
);

  // written cells of the items at s9 to s12
  localparam int HOPS = 4;
  localparam logic [STAMP_BITS-1:0] AGE_LIMIT = STAMP_BITS'(STAMP_AGE_LIMIT);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef struct packed {
    logic [CMS_IDX_W-1:0] index;
    cms_cell_t            data;
  } cms_write_t;

  typedef logic [CMS_ROWS-1:0] row_mask_t;

  function automatic logic [COUNT_W-1:0] min_count(cms_counts_t counts);
    logic [COUNT_W-1:0] low01;
    logic [COUNT_W-1:0] low23;
    low01 = (counts[1] < counts[0]) ? counts[1] : counts[0];
    low23 = (counts[3] < counts[2]) ? counts[3] : counts[2];
    return (low23 < low01) ? low23 : low01;
  endfunction

  if (CMS_ROWS != 4) begin : g_rows_check
    $error("shm_vol_cms takes the minimum of exactly four rows");
  end

  logic                                             lookup;
  logic                                             access;
  logic        [      CMS_ROWS-1:0][CMS_CELL_W-1:0] rd_data;

  row_mask_t   [          HOPS-1:0]                 wr_en_r;
  cms_write_t  [          HOPS-1:0][  CMS_ROWS-1:0] wr_r;
  row_mask_t                                        wr_en_nxt;
  cms_write_t  [      CMS_ROWS-1:0]                 wr_nxt;
  logic                                             wr_load;

  logic                                             s7_load;
  logic        [THRESHOLD_BITS-1:0]                 s7_margin;
  logic                                             s7_reachable;
  cms_cell_t   [      CMS_ROWS-1:0]                 s8_cell_nxt;
  row_mask_t                                        s8_overdue_nxt;
  row_mask_t                                        s8_fresh_nxt;
  row_mask_t                                        s8_reach_nxt;
  row_mask_t                                        s8_hop_index_nxt;
  cms_cell_t   [      CMS_ROWS-1:0]                 s8_cell_r;
  row_mask_t                                        s8_overdue_r;
  row_mask_t                                        s8_fresh_r;
  row_mask_t                                        s8_reach_r;
  row_mask_t                                        s8_hop_index_r;
  logic        [THRESHOLD_BITS-1:0]                 s8_margin_r;
  logic                                             s8_margin_zero_r;
  logic                                             s8_reachable_r;

  row_mask_t                                        hop;
  row_mask_t                                        hop_fresh;
  row_mask_t                                        hop_reach;
  cms_cell_t   [      CMS_ROWS-1:0]                 value;
  row_mask_t                                        fresh;
  row_mask_t                                        reach;
  row_mask_t                                        retire;
  cms_counts_t                                      count;
  cms_counts_t                                      count_new;

  logic                                             hdr_read;
  logic                                             sw_read;
  logic                                             scan_item;
  logic                                             init_item;
  logic                                             sw_done_r;
  cms_counts_t                                      result;

  // tables
  // a header learns at s4 whether it is listed, so every header looks up its live copy and the
  // macro access at s6 follows cms_read
  always_comb begin
    case (i_s4.ctx.kind)
      ITEM_HDR, ITEM_SCAN: lookup = i_s4.valid;
      ITEM_SW: lookup = i_s4.valid && (i_sw_cmd.op == OP_CMS_READ);
      default: lookup = 1'b0;
    endcase
  end

  assign access = i_s6.valid && i_s6.cms_read;

  for (genvar r = 0; r < CMS_ROWS; r++) begin : g_row
    shm_ram_1r1w #(
        .DEPTH        (CMS_DEPTH),
        .WIDTH        (CMS_CELL_W),
        .LIVE_IN_FLOPS(1'b0)
    ) u_ram (
        .i_clk      (i_clk),
        .i_rd_en    (lookup),
        .i_rd_addr  (i_s4.hash.row_index[r]),
        .i_rd_access(access),
        .o_rd_data  (rd_data[r]),
        .i_wr_en    (wr_en_r[0][r]),
        .i_wr_addr  (wr_r[0][r].index),
        .i_wr_data  (CMS_CELL_W'(wr_r[0][r].data))
    );
  end

  // s7 threshold margin
  // the updated count reaches the threshold exactly when the count read reaches the threshold
  // minus the increment, so s8 compares without the add in front
  assign s7_margin = (i_s7_threshold > THRESHOLD_BITS'(i_s7.incr)) ?
      i_s7_threshold - THRESHOLD_BITS'(i_s7.incr) : '0;

  if (COUNT_W < THRESHOLD_BITS) begin : g_reach_limit
    assign s7_reachable = i_s7_threshold <= THRESHOLD_BITS'(COUNT_MAX);
  end else begin : g_reach_any
    assign s7_reachable = 1'b1;
  end

  // s7 forwarding
  // the oldest hop is applied first, so the youngest write wins
  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      s8_cell_nxt[r] = cms_cell_t'(rd_data[r]);
      for (int h = HOPS - 1; h >= 0; h--) begin
        if (wr_en_r[h][r] && (wr_r[h][r].index == i_s7.hash.row_index[r])) begin
          s8_cell_nxt[r] = wr_r[h][r].data;
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      s8_overdue_nxt[r] = (i_s7.hash.row_index[r] < i_s7.ctx.sweep_pos) ? i_s7.ctx.cur_pass_old :
          i_s7.ctx.prev_pass_old;
      s8_fresh_nxt[r] = !s8_overdue_nxt[r] && (s8_cell_nxt[r].stamp == i_s7.ctx.epoch);
      s8_reach_nxt[r] = !s8_fresh_nxt[r] ? (s7_margin == '0) :
          (THRESHOLD_BITS'(s8_cell_nxt[r].count) >= s7_margin);
      s8_hop_index_nxt[r] = i_s8.hash.row_index[r] == i_s7.hash.row_index[r];
    end
  end

  assign s7_load = i_s7.valid && i_s7.cms_read;

  always_ff @(posedge i_clk) begin
    if (s7_load) begin
      s8_cell_r <= s8_cell_nxt;
      s8_overdue_r <= s8_overdue_nxt;
      s8_fresh_r <= s8_fresh_nxt;
      s8_reach_r <= s8_reach_nxt;
      s8_hop_index_r <= s8_hop_index_nxt;
      s8_margin_r <= s7_margin;
      s8_margin_zero_r <= s7_margin == '0;
      s8_reachable_r <= s7_reachable;
    end
  end

  // last hop
  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      hop[r] = wr_en_r[0][r] && s8_hop_index_r[r];
      hop_fresh[r] = !s8_overdue_r[r] && (wr_r[0][r].data.stamp == i_s8.ctx.epoch);
      hop_reach[r] = !hop_fresh[r] ? s8_margin_zero_r :
          (THRESHOLD_BITS'(wr_r[0][r].data.count) >= s8_margin_r);
      value[r] = hop[r] ? wr_r[0][r].data : s8_cell_r[r];
      fresh[r] = hop[r] ? hop_fresh[r] : s8_fresh_r[r];
      reach[r] = hop[r] ? hop_reach[r] : s8_reach_r[r];
    end
  end

  // counts and retirement
  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      logic [COUNT_W:0] sum;
      logic [STAMP_BITS-1:0] age;
      count[r] = fresh[r] ? value[r].count : '0;
      sum = {1'b0, count[r]} + (COUNT_W + 1)'(i_s8.incr);
      count_new[r] = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
      age = i_s8.ctx.epoch - value[r].stamp;
      retire[r] = (s8_overdue_r[r] || (age >= AGE_LIMIT)) && (value[r].count != '0);
    end
  end

  assign hdr_read = i_s8.valid && (i_s8.ctx.kind == ITEM_HDR) && i_s8.cms_read;
  assign sw_read = i_s8.valid && (i_s8.ctx.kind == ITEM_SW) && i_s8.cms_read;
  assign scan_item = i_s8.valid && (i_s8.ctx.kind == ITEM_SCAN);
  assign init_item = i_s8.valid && (i_s8.ctx.kind == ITEM_INIT);

  assign o_s8_cross = hdr_read && s8_reachable_r && (&reach);

  // decision
  // i_s8_listed arrives late from the policer, so it gates only the header write enable
  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      wr_nxt[r].index = i_s8.hash.row_index[r];
      wr_nxt[r].data.stamp = i_s8.ctx.epoch;
      if (init_item) begin
        wr_en_nxt[r]   = 1'b1;
        wr_nxt[r].data = '0;
      end else if (scan_item) begin
        wr_en_nxt[r] = retire[r];
        wr_nxt[r].data.count = '0;
      end else if (sw_read) begin
        wr_en_nxt[r] = 1'b0;
        wr_nxt[r].data.count = count[r];
      end else begin
        wr_en_nxt[r] = hdr_read && !i_s8_listed;
        wr_nxt[r].data.count = count_new[r];
      end
    end
  end

  assign wr_load = i_s8.valid && (i_s8.cms_read || (i_s8.ctx.kind == ITEM_INIT));

  // s9 and the forwarding hops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      wr_en_r <= {wr_en_r[HOPS-2:0], wr_en_nxt};
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_load) begin
      wr_r[0] <= wr_nxt;
    end
  end

  for (genvar h = 1; h < HOPS; h++) begin : g_hop
    for (genvar r = 0; r < CMS_ROWS; r++) begin : g_row
      always_ff @(posedge i_clk) begin
        if (wr_en_r[h-1][r]) begin
          wr_r[h][r] <= wr_r[h-1][r];
        end
      end
    end
  end

  // results
  // the s9 write data holds the updated counts of a header and the counts read by OP_CMS_READ
  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      result[r] = wr_r[0][r].data.count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_done_r <= 1'b0;
    end else begin
      sw_done_r <= sw_read;
    end
  end

  assign o_s9_estimate = min_count(result);
  assign o_s9_sw_done = sw_done_r;
  assign o_s9_sw_resp.count = result;
  assign o_s9_sw_resp.estimate = o_s9_estimate;
  assign o_s9_write = |wr_en_r[0];

`ifndef SYNTHESIS
  logic s5_maint;
  logic s7_scan;
  logic hdr_unlisted;
  logic [CMS_DEPTH-1:0] shadow_known[CMS_ROWS];
  cms_cell_t shadow[CMS_ROWS][CMS_DEPTH];
  row_mask_t s8_sequential;
  logic [6:5] looked_up_r;

  assign s5_maint = i_s5.valid && (i_s5.ctx.kind inside {ITEM_INIT, ITEM_SCAN});
  assign s7_scan = i_s7.valid && (i_s7.ctx.kind == ITEM_SCAN);
  assign hdr_unlisted = i_s8.valid && (i_s8.ctx.kind == ITEM_HDR) && !i_s8_listed;

  // lookups carried with their items and cleared by reset like the stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      looked_up_r <= '0;
    end else begin
      looked_up_r <= {looked_up_r[5], lookup};
    end
  end

  // sequential copy of the table, written in item order at s9
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      if (wr_en_r[0][r]) begin
        shadow[r][wr_r[0][r].index] <= wr_r[0][r].data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      if (!i_rst_n) begin
        shadow_known[r] <= '0;
      end else if (wr_en_r[0][r]) begin
        shadow_known[r][wr_r[0][r].index] <= 1'b1;
      end
    end
  end

  // the value an item uses at s8 is the sequential one, with the write of the item ahead applied
  always_comb begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      if (wr_en_r[0][r] && (wr_r[0][r].index == i_s8.hash.row_index[r])) begin
        s8_sequential[r] = value[r] == wr_r[0][r].data;
      end else begin
        s8_sequential[r] = !shadow_known[r][i_s8.hash.row_index[r]] ||
            (value[r] == shadow[r][i_s8.hash.row_index[r]]);
      end
    end
  end

  a_sequential :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s8.valid && i_s8.cms_read |-> &s8_sequential);

  a_unlisted_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_unlisted |-> i_s8.cms_read);

  a_listed_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s8.valid && (i_s8.ctx.kind == ITEM_HDR) && i_s8_listed |-> wr_en_nxt == '0);

  a_write_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_en_nxt != '0) |-> i_s8.valid);

  a_write_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_en_nxt != '0) && !init_item |-> i_s8.cms_read);

  a_cross_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s8_cross |-> hdr_read);

  // maintenance items carry their own index in every row, and init items never read
  a_maint_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_maint |-> i_s5.hash.row_index == {CMS_ROWS{i_s5.ctx.maint_index}});

  a_scan_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_maint |-> i_s5.cms_read == (i_s5.ctx.kind == ITEM_SCAN));

  a_scan_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s7_scan |-> i_s7.ctx.maint_index == i_s7.ctx.sweep_pos);

  // read data lines up with the items that asked for it
  a_read_s6 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(lookup, 2));

  a_read_s7 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s7_load |-> $past(access));

  a_sw_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_s8.valid && (i_s8.ctx.kind == ITEM_SW) |-> wr_en_nxt == '0);

  // ram enables
  // only a header may look up and then skip the access, because it learns at s4 whether it is
  // listed
  a_lookup_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lookup |-> i_s4.valid && (i_s4.ctx.kind != ITEM_INIT));

  a_lookup_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    looked_up_r[6] && (i_s6.ctx.kind != ITEM_HDR) |-> access);

  a_ram_write_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_en_r[0] != '0) |-> $past(
      i_s8.valid
  ));

  // a scan op writes a row only to clear its count
  for (genvar r = 0; r < CMS_ROWS; r++) begin : g_scan_checks
    a_scan_write_changes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_item && wr_en_nxt[r] |-> wr_nxt[r].data.count != value[r].count);
  end
`endif

endmodule
