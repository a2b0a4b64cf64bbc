module shm_vol_formal
  import shm_vol_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_s_axis_desc_tvalid,
    input logic [   DESC_W-1:0] i_s_axis_desc_tdata,
    input logic [TIME_BITS-1:0] i_time_ns,
    input logic                 i_m_axis_verdict_tready,
    input logic                 i_m_axis_event_tready,
    input logic                 i_s_axi_cfg_awvalid,
    input logic [         11:0] i_s_axi_cfg_awaddr,
    input logic [          2:0] i_s_axi_cfg_awprot,
    input logic                 i_s_axi_cfg_wvalid,
    input logic [         31:0] i_s_axi_cfg_wdata,
    input logic [          3:0] i_s_axi_cfg_wstrb,
    input logic                 i_s_axi_cfg_bready,
    input logic                 i_s_axi_cfg_arvalid,
    input logic [         11:0] i_s_axi_cfg_araddr,
    input logic [          2:0] i_s_axi_cfg_arprot,
    input logic                 i_s_axi_cfg_rready
);

  logic                 desc_tready;
  logic                 verdict_tvalid;
  logic [VERDICT_W-1:0] verdict_tdata;
  logic                 event_tvalid;
  logic [  EVENT_W-1:0] event_tdata;
  logic                 axi_awready;
  logic                 axi_wready;
  logic                 axi_bvalid;
  logic [          1:0] axi_bresp;
  logic                 axi_arready;
  logic                 axi_rvalid;
  logic [         31:0] axi_rdata;
  logic [          1:0] axi_rresp;

  shm_vol_top u_dut (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_s_axis_desc_tvalid   (i_s_axis_desc_tvalid),
      .o_s_axis_desc_tready   (desc_tready),
      .i_s_axis_desc_tdata    (i_s_axis_desc_tdata),
      .i_time_ns              (i_time_ns),
      .o_m_axis_verdict_tvalid(verdict_tvalid),
      .i_m_axis_verdict_tready(i_m_axis_verdict_tready),
      .o_m_axis_verdict_tdata (verdict_tdata),
      .o_m_axis_event_tvalid  (event_tvalid),
      .i_m_axis_event_tready  (i_m_axis_event_tready),
      .o_m_axis_event_tdata   (event_tdata),
      .i_s_axi_cfg_awvalid    (i_s_axi_cfg_awvalid),
      .o_s_axi_cfg_awready    (axi_awready),
      .i_s_axi_cfg_awaddr     (i_s_axi_cfg_awaddr),
      .i_s_axi_cfg_awprot     (i_s_axi_cfg_awprot),
      .i_s_axi_cfg_wvalid     (i_s_axi_cfg_wvalid),
      .o_s_axi_cfg_wready     (axi_wready),
      .i_s_axi_cfg_wdata      (i_s_axi_cfg_wdata),
      .i_s_axi_cfg_wstrb      (i_s_axi_cfg_wstrb),
      .o_s_axi_cfg_bvalid     (axi_bvalid),
      .i_s_axi_cfg_bready     (i_s_axi_cfg_bready),
      .o_s_axi_cfg_bresp      (axi_bresp),
      .i_s_axi_cfg_arvalid    (i_s_axi_cfg_arvalid),
      .o_s_axi_cfg_arready    (axi_arready),
      .i_s_axi_cfg_araddr     (i_s_axi_cfg_araddr),
      .i_s_axi_cfg_arprot     (i_s_axi_cfg_arprot),
      .o_s_axi_cfg_rvalid     (axi_rvalid),
      .i_s_axi_cfg_rready     (i_s_axi_cfg_rready),
      .o_s_axi_cfg_rdata      (axi_rdata),
      .o_s_axi_cfg_rresp      (axi_rresp)
  );

  // keys are only compared for equality, so a few values are enough to make every way of a row
  // match or differ
  localparam int KEY_KEPT = 3;

  // bucket figures only feed compares and adds whose results are copied into rows, so small values
  // reach every outcome of the conform test
  localparam int TAT_KEPT = 16;
  localparam int NOW_KEPT = TAT_KEPT - TAT_FRAC - 2;

  // millisecond times, hold times and expiries are kept small for the same reason. an expiry of a
  // few milliseconds ahead or behind reaches live, expired and refreshed entries alike.
  localparam int MS_KEPT = 6;
  localparam int EXPIRY_KEPT = MS_KEPT + 1;

  // thresholds below 256 still meet counts on both sides of them and saturated sums, while the
  // compare of the threshold test stays narrow enough for the solver to match the two forms of it
  localparam int THRESHOLD_KEPT = 8;

  // rows written by a cut policer decision
  localparam int ROW_KEPT = 8;

  // reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) i_rst_n == started_r);

  // the .sby scripts cut the hash network, so its outputs are free within the set range
  assume property (@(posedge i_clk) u_dut.hash_out.pol_set <= POL_SET_W'(POL_SETS - 1));

`ifdef CUT_CONFIG
  // cut configuration
  // the banks keep the register ranges that the scanner relies on, and the captured command holds
  // from its OP_CMD write until it completes at s9, with one op outstanding
  logic sw_inflight;
  logic sw_held_r;
  sw_cmd_t sw_cmd_r;

  always_comb begin
    sw_inflight = 1'b0;
    for (int k = 1; k <= 9; k++) begin
      sw_inflight |= u_dut.stage[k].valid && (u_dut.stage[k].ctx.kind == ITEM_SW);
    end
  end

  always_ff @(posedge i_clk) begin
    sw_held_r <= u_dut.sw_pending || sw_inflight;
    sw_cmd_r  <= u_dut.sw_cmd;
  end

  assume property (@(posedge i_clk) !(started_r && sw_held_r) || (u_dut.sw_cmd == sw_cmd_r));
  assume property (@(posedge i_clk) !(u_dut.sw_pending && sw_inflight));
  assume property (@(posedge i_clk)
    !(u_dut.sw_pending || sw_inflight) ||
    ((u_dut.sw_cmd.op != OP_NONE) && (u_dut.sw_cmd.op <= OP_CMS_READ) &&
     !u_dut.sw_cmd.hold_ms[HOLD_MS_BITS-1]));

  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_bank_range
    assume property (@(posedge i_clk)
      (u_dut.bank_cfg[b].scan_interval >= SCAN_INTERVAL_BITS'(SCAN_INTERVAL_MIN)) &&
      (u_dut.bank_cfg[b].scan_interval <= SCAN_INTERVAL_BITS'(SCAN_INTERVAL_MAX)) &&
      (u_dut.bank_cfg[b].hold_ms != '0) && !u_dut.bank_cfg[b].hold_ms[HOLD_MS_BITS-1]);
  end
`endif

`ifdef CUT_TIME
  // cut time base
  // the millisecond clock still moves by at most one per cycle and never back, which the early
  // lookup and the scanner rely on
  logic [MS_BITS-1:0] ms_r;

  always_ff @(posedge i_clk) begin
    ms_r <= u_dut.u_age.ms;
  end

  assume property (@(posedge i_clk)
    !started_r || (u_dut.u_age.ms == ms_r) || (u_dut.u_age.ms == ms_r + MS_BITS'(1)));
`endif

  // first cycle out of reset of a warm start
  logic warm_cycle;

  // internal views
  item_t s7_item;
  item_t s8_item;
  item_t s10_item;
  verdict_t verdict_out;
  verdict_t verdict_s10;
  logic s8_hdr;
  logic s8_cms_reads;
  logic s8_pol_reads;
  logic s8_skips;
  logic s10_hdr;
  logic s10_policed;
  logic scan_short;

  assign s7_item = u_dut.stage[7];
  assign s8_item = u_dut.stage[8];
  assign s10_item = u_dut.stage[10];
  assign verdict_out = verdict_t'(verdict_tdata);
  assign verdict_s10 = u_dut.verdict_s10;
  assign s8_hdr = s8_item.valid && (s8_item.ctx.kind == ITEM_HDR);
  assign s8_cms_reads = s8_item.valid && s8_item.cms_read;
  assign s8_pol_reads = u_dut.u_pol.u_decide.is_hdr || u_dut.u_pol.u_decide.is_scan ||
      u_dut.u_pol.u_decide.is_sw_insert || u_dut.u_pol.u_decide.is_sw_delete ||
      u_dut.u_pol.u_decide.is_sw_read;
  assign s8_skips = s8_hdr && !s8_item.cms_read;
  assign s10_hdr = s10_item.valid && (s10_item.ctx.kind == ITEM_HDR);
  assign scan_short = u_dut.inject && (u_dut.age_ctx.kind == ITEM_SCAN) && !u_dut.age_ctx.scan_pol;
  assign s10_policed = s10_hdr &&
      ((verdict_s10.reason == RSN_CONFORM) || (verdict_s10.reason == RSN_EXCEED));

  // table ports
  typedef struct packed {
    logic [CMS_IDX_W-1:0] index;
    cms_cell_t            data;
  } cms_write_t;

  logic       [CMS_ROWS-1:0]                cms_wr_en;
  logic       [CMS_ROWS-1:0][CMS_IDX_W-1:0] cms_wr_index;
  cms_cell_t  [CMS_ROWS-1:0]                cms_wr_cell;
  cms_write_t [CMS_ROWS-1:0]                cms_s8_wr;
  cms_cell_t  [CMS_ROWS-1:0]                cms_s8_cell;
  cms_cell_t  [CMS_ROWS-1:0]                cms_s8_value;

  assign cms_s8_wr = u_dut.u_cms.wr_nxt;
  assign cms_s8_value = u_dut.u_cms.value;

  for (genvar r = 0; r < CMS_ROWS; r++) begin : g_cms_port
    assign cms_wr_en[r] = u_dut.u_cms.g_row[r].u_ram.i_wr_en;
    assign cms_wr_index[r] = u_dut.u_cms.g_row[r].u_ram.i_wr_addr;
    assign cms_wr_cell[r] = cms_cell_t'(u_dut.u_cms.g_row[r].u_ram.i_wr_data);
    assign cms_s8_cell[r] = cms_s8_wr[r].data;
  end

  // reference state
  cms_cell_t [CMS_ROWS-1:0] cms_cell;
  pol_row_t pol_row;
  logic cms_count_ok;
  logic cms_write_ok;
  logic cms_cross;
  logic s8_live;
  logic s10_live;
  logic [SEQ_W-1:0] sent_seq;
  logic [7:0] owed;
  logic release_late;
  logic release_lag;
  logic bank_flip_busy;
  logic bank_changed;
  logic [PIPE_LAST:1] stage_bank;
  action_e [PROFILES-1:0] s10_actions;

  shm_vol_shadow u_shadow (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hdr_accept    (u_dut.hdr_accept),
      .i_verdict_valid (verdict_tvalid),
      .i_verdict_ready (i_m_axis_verdict_tready),
      .i_cms_wr_en     (cms_wr_en),
      .i_cms_wr_index  (cms_wr_index),
      .i_cms_wr_cell   (cms_wr_cell),
      .i_pol_wr_en     (u_dut.u_pol.u_ram.i_wr_en),
      .i_pol_wr_set    (u_dut.u_pol.u_ram.i_wr_addr),
      .i_pol_wr_row    (pol_row_t'(u_dut.u_pol.u_ram.i_wr_data)),
      .i_s7            (s7_item),
      .i_s8            (s8_item),
      .i_s7_threshold  (u_dut.bank_cfg[s7_item.ctx.bank].threshold),
      .i_s8_listed     (u_dut.s8_listed),
      .i_s8_cms_value  (cms_s8_value),
      .i_s8_cms_count  (u_dut.u_cms.count),
      .i_s8_cms_wr_en  (u_dut.u_cms.wr_en_nxt),
      .i_s8_cms_wr_cell(cms_s8_cell),
      .i_ms            (u_dut.ms_now),
      .i_scan_interval (u_dut.bank_cfg[u_dut.active_bank].scan_interval),
      .i_sw_take       (u_dut.sw_take),
      .i_scan_short    (scan_short),
      .i_warm          (warm_cycle),
      .i_bank          (u_dut.active_bank),
      .i_bank_inflight (u_dut.bank_inflight),
      .i_bank_cfg      (u_dut.bank_cfg),
      .o_cms_cell      (cms_cell),
      .o_pol_row       (pol_row),
      .o_cms_count_ok  (cms_count_ok),
      .o_cms_write_ok  (cms_write_ok),
      .o_cms_cross     (cms_cross),
      .o_s8_live       (s8_live),
      .o_s10_live      (s10_live),
      .o_sent_seq      (sent_seq),
      .o_owed          (owed),
      .o_release_late  (release_late),
      .o_release_lag   (release_lag),
      .o_bank_flip_busy(bank_flip_busy),
      .o_bank_changed  (bank_changed),
      .o_stage_bank    (stage_bank),
      .o_s10_actions   (s10_actions)
  );

  // the scanner releases an auto entry long before its expiry is 2^30 ms past, so no entry is near
  // the point where the signed compare wraps and it would read as live again
  function automatic logic expiry_kept(pol_row_t row, logic [MS_BITS-1:0] now);
    logic kept;
    logic [MS_BITS-1:0] diff;
    kept = 1'b1;
    for (int w = 0; w < POL_WAYS; w++) begin
      diff = row.way[w].expiry - now;
      kept &= !row.way[w].valid || row.way[w].is_static || !(diff[31] && !diff[30]);
    end
    return kept;
  endfunction

  function automatic logic keys_unique(pol_row_t row);
    logic unique_keys;
    unique_keys = 1'b1;
    for (int a = 0; a < POL_WAYS; a++) begin
      for (int b = a + 1; b < POL_WAYS; b++) begin
        unique_keys &= !(row.way[a].valid && row.way[b].valid && (row.way[a].key == row.way[b].key));
      end
    end
    return unique_keys;
  endfunction

`ifdef WARM_START
  // warm start
  // the .sby script cuts the initialization counter, which is then held at its final value, so
  // headers can enter one cycle after reset while the tables keep whatever they held
  localparam int INIT_END = CMS_DEPTH + PIPE_LAST;
  localparam int INIT_COUNT_W = $clog2(INIT_END + 1);

  logic settled_r = 1'b0;
  logic warm_tables;
  logic warm_rows_narrow;
  logic warm_profiles;
  pol_row_t warm_pol_row;

  always_ff @(posedge i_clk) begin
    settled_r <= started_r;
  end

  assign warm_cycle = started_r && !settled_r;

  assume property (@(posedge i_clk) u_dut.u_age.init_done_r);
  assume property (@(posedge i_clk) u_dut.u_age.init_count_r == INIT_COUNT_W'(INIT_END));

  // tables as the design keeps them, in the first cycle out of reset
  logic [CMS_ROWS-1:0] warm_cms;

  for (genvar r = 0; r < CMS_ROWS; r++) begin : g_warm_cms
    always_comb begin
      warm_cms[r] = 1'b1;
      for (int i = 0; i < CMS_DEPTH; i++) begin
        warm_cms[r] &= u_shadow.cms_table_r[r][i] ==
            cms_cell_t'(u_dut.u_cms.g_row[r].u_ram.g_flops.mem[i]);
      end
    end
  end

  always_comb begin
    warm_tables = &warm_cms;
    warm_rows_narrow = 1'b1;
    warm_profiles = 1'b1;
    for (int s = 0; s < POL_SETS; s++) begin
      warm_pol_row = pol_row_t'(u_dut.u_pol.u_ram.g_flops.mem[s]);
      warm_rows_narrow &= warm_pol_row[POL_ROW_W-1:ROW_KEPT] == '0;
      warm_tables &= u_shadow.pol_table_r[s] == warm_pol_row;
      warm_tables &= keys_unique(warm_pol_row);
      warm_tables &= expiry_kept(warm_pol_row, u_dut.ms_now);
      for (int w = 0; w < POL_WAYS; w++) begin
        warm_profiles &= !warm_pol_row.way[w].valid || (int'(warm_pol_row.way[w].profile) < PROFILES);
      end
`ifdef NARROW_DATA
      for (int w = 0; w < POL_WAYS; w++) begin
        warm_tables &= warm_pol_row.way[w].key[KEY_W-1:KEY_KEPT] == '0;
        warm_tables &= warm_pol_row.way[w].tat[TAT_W-1:TAT_KEPT] == '0;
        warm_tables &= warm_pol_row.way[w].expiry[MS_BITS-1:EXPIRY_KEPT] == '0;
      end
`endif
    end
  end

  assume property (@(posedge i_clk) !warm_cycle || warm_tables);
`else
  assign warm_cycle = 1'b0;

  // initialization writes end before the input opens
  f_init_order :
  assert property (@(posedge i_clk)
    !(i_rst_n && u_dut.init_done) || (u_dut.u_age.init_count_r >= CMS_DEPTH));
`endif

`ifdef NARROW_DATA
  assume property (@(posedge i_clk) u_dut.key_out[KEY_W-1:KEY_KEPT] == '0);
  assume property (@(posedge i_clk) u_dut.sw_cmd.key[KEY_W-1:KEY_KEPT] == '0);
  assume property (@(posedge i_clk) u_dut.u_age.now_r[TIME_BITS-1:NOW_KEPT] == '0);
  assume property (@(posedge i_clk) u_dut.u_age.ms[MS_BITS-1:MS_KEPT] == '0);
  assume property (@(posedge i_clk) u_dut.sw_cmd.hold_ms[HOLD_MS_BITS-1:MS_KEPT] == '0);

  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_narrow_bank
    assume property (@(posedge i_clk)
      (u_dut.bank_cfg[b].hold_ms[HOLD_MS_BITS-1:MS_KEPT] == '0) &&
      (u_dut.bank_cfg[b].threshold[THRESHOLD_BITS-1:THRESHOLD_KEPT] == '0));
  end

  for (genvar p = 0; p < PROFILES; p++) begin : g_narrow_cost
    assume property (@(posedge i_clk)
      (u_dut.s8_costs[p].cost[COST_W-1:TAT_KEPT] == '0) &&
      (u_dut.s8_costs[p].limit[TAT_W-1:TAT_KEPT] == '0) &&
      (u_dut.s8_costs[p].now_plus_cost[TAT_W-1:TAT_KEPT] == '0));
  end
`endif

`ifdef CHECK_CMS
  f_cms_cells :
  assert property (@(posedge i_clk) !(i_rst_n && s8_cms_reads) || (cms_s8_value == cms_cell));
`endif

`ifdef CHECK_CMS_RULE
  f_cms_count :
  assert property (@(posedge i_clk) !i_rst_n || cms_count_ok);

  f_cms_write :
  assert property (@(posedge i_clk) !i_rst_n || cms_write_ok);

  f_cms_cross :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.s8_cross == cms_cross));
`endif

`ifdef CHECK_POL
  // the .sby script cuts the policer decision, so any row can be written, but only by an item at s8
  assume property (@(posedge i_clk) !u_dut.u_pol.s9_wr_nxt || s8_item.valid);

  // forwarding moves rows by set and write enable and never looks into them, so rows that differ
  // only in their low bits show every wrong choice of row
  assume property (@(posedge i_clk) u_dut.u_pol.row_nxt[POL_ROW_W-1:ROW_KEPT] == '0);
  assume property (@(posedge i_clk) !warm_cycle || warm_rows_narrow);

  f_pol_row :
  assert property (@(posedge i_clk)
    !(i_rst_n && s8_pol_reads) || (u_dut.u_pol.u_decide.row == pol_row));

  // the table memory keeps the reference rows, which the induction step needs
  logic pol_mem_kept;

  always_comb begin
    pol_mem_kept = 1'b1;
    for (int s = 0; s < POL_SETS; s++) begin
      pol_mem_kept &= u_shadow.pol_table_r[s] == pol_row_t'(u_dut.u_pol.u_ram.g_flops.mem[s]);
    end
  end

  f_pol_mem :
  assert property (@(posedge i_clk) !i_rst_n || pol_mem_kept);
`endif

`ifdef ASSUME_POL_ROW
  // the .sby script cuts the carried row at s8, and the row that vol_pol proves takes its place
  assume property (@(posedge i_clk)
    !(i_rst_n && s8_pol_reads) || (u_dut.u_pol.u_decide.row == pol_row));
`endif

`ifdef CHECK_SKIP
  f_skip_listed :
  assert property (@(posedge i_clk) !(i_rst_n && s8_skips) || u_dut.s8_listed);
`endif

`ifdef CHECK_KEYS
  // the reference table keeps the rows written at s9, so this is the same statement for every row
  // and the induction step needs it
  logic table_unique;

  always_comb begin
    table_unique = 1'b1;
    for (int s = 0; s < POL_SETS; s++) begin
      table_unique &= keys_unique(u_shadow.pol_table_r[s]);
    end
  end

  f_table_unique :
  assert property (@(posedge i_clk) !i_rst_n || table_unique);

  f_keys_unique :
  assert property (@(posedge i_clk) !(i_rst_n && u_dut.u_pol.u_ram.i_wr_en) || keys_unique(
      pol_row_t'(u_dut.u_pol.u_ram.i_wr_data)
  ));
`endif

`ifdef CHECK_EXPIRY
  f_listed_live :
  assert property (@(posedge i_clk) !(i_rst_n && u_dut.s8_listed) || s8_live);

  f_live_listed :
  assert property (@(posedge i_clk) !(i_rst_n && s8_live) || u_dut.s8_listed);

  f_verdict_policed :
  assert property (@(posedge i_clk) !(i_rst_n && s10_policed) || s10_live);
`endif

`ifdef CHECK_VERDICT
  f_verdict_seq :
  assert property (@(posedge i_clk) !(i_rst_n && verdict_tvalid) || (verdict_out.seq == sent_seq));

  f_verdict_header :
  assert property (@(posedge i_clk) !(i_rst_n && verdict_tvalid) || (owed != '0));

  // induction helpers
  // headers still owed are in the pipeline or the verdict fifo, in order, with consecutive numbers
  localparam int FIFO_PW = $clog2(VFIFO_DEPTH);

  logic [7:0] owed_count;
  logic [PIPE_LAST-1:0] stage_seq_ok;
  logic [VFIFO_DEPTH-1:0] fifo_seq_ok;
  logic [SEQ_W-1:0] younger;

  always_comb begin
    owed_count = 8'(u_dut.u_verdict.vfifo_count);
    younger = '0;
    stage_seq_ok = '1;
    for (int k = 1; k <= PIPE_LAST; k++) begin
      if (u_dut.stage[k].valid && (u_dut.stage[k].ctx.kind == ITEM_HDR)) begin
        owed_count += 8'(1);
        younger += SEQ_W'(1);
        stage_seq_ok[k-1] = u_dut.stage[k].ctx.seq == u_dut.seq_r - younger;
      end
    end
    for (int i = 0; i < VFIFO_DEPTH; i++) begin
      fifo_seq_ok[i] = (i >= int'(u_dut.u_verdict.vfifo_count)) ||
          (u_dut.u_verdict.u_vfifo.mem[FIFO_PW'(u_dut.u_verdict.u_vfifo.rd_ptr_r + FIFO_PW'(i))][VERDICT_W-1-:SEQ_W] ==
           sent_seq + SEQ_W'(i));
    end
  end

  f_owed_count :
  assert property (@(posedge i_clk) !i_rst_n || (owed == owed_count));

  f_owed_seq :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.seq_r == sent_seq + SEQ_W'(owed)));

  f_owed_room :
  assert property (@(posedge i_clk) !i_rst_n || (owed <= 8'(VFIFO_DEPTH)));

  f_stage_seq :
  assert property (@(posedge i_clk) !i_rst_n || (&stage_seq_ok));

  f_fifo_seq :
  assert property (@(posedge i_clk) !i_rst_n || (&fifo_seq_ok));

  f_s11_seq :
  assert property (@(posedge i_clk)
    !(i_rst_n && u_dut.s11_verdict_valid) || (u_dut.verdict_s11_r.seq == u_dut.stage[11].ctx.seq));

  f_fifo_pointers :
  assert property (@(posedge i_clk)
    !i_rst_n ||
    (u_dut.u_verdict.u_vfifo.wr_ptr_r == FIFO_PW'(u_dut.u_verdict.u_vfifo.rd_ptr_r + FIFO_PW'(u_dut.u_verdict.vfifo_count))));
`endif

`ifdef CHECK_RELEASE
  // software ops are left to simulation, because with them the solver stalls at the first frame
  // in which a release can be late
  assume property (@(posedge i_clk) !i_rst_n || !u_dut.sw_pending);

  f_release_bound :
  assert property (@(posedge i_clk) !i_rst_n || !release_late);

  f_release_lag :
  assert property (@(posedge i_clk) !i_rst_n || !release_lag);
`endif

`ifdef CHECK_DECIDE
  // the cost figures of every profile follow the bucket arithmetic from the cut cost, the item's
  // now and the profile's tolerance in the item's bank
  cfg_bank_t s8_bank;
  logic [TAT_W-1:0] s8_now;

  assign s8_bank = u_dut.bank_cfg[s8_item.ctx.bank];
  assign s8_now  = {s8_item.ctx.now, TAT_FRAC'(0)};

  for (genvar p = 0; p < PROFILES; p++) begin : g_cost_rule
    logic [TAT_W-1:0] tolerance;

    assign tolerance = TAT_W'({s8_bank.profile[p].tolerance_ns, TAT_FRAC'(0)});

    assume property (@(posedge i_clk)
      (u_dut.s8_costs[p].fits == (TAT_W'(u_dut.s8_costs[p].cost) <= tolerance)) &&
      (u_dut.s8_costs[p].now_plus_cost == s8_now + TAT_W'(u_dut.s8_costs[p].cost)) &&
      (!u_dut.s8_costs[p].fits ||
       (u_dut.s8_costs[p].limit == s8_now + tolerance - TAT_W'(u_dut.s8_costs[p].cost))));
  end

  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_profile_range
    assume property (@(posedge i_clk) int'(u_dut.bank_cfg[b].detect_profile) < PROFILES);
`ifdef NARROW_DATA
    for (genvar p = 0; p < PROFILES; p++) begin : g_narrow_tolerance
      assume property (@(posedge i_clk)
        u_dut.bank_cfg[b].profile[p].tolerance_ns[TOLERANCE_W-1:TAT_KEPT-TAT_FRAC] == '0);
    end
`endif
  end

  assume property (@(posedge i_clk) int'(u_dut.sw_cmd.profile) < PROFILES);
  assume property (@(posedge i_clk) !warm_cycle || warm_profiles);

  logic ref_bucket_ok;
  logic ref_insert_ok;
  logic ref_overflow_ok;
  logic ref_sw_ok;
  logic ref_scan_ok;
  logic ref_other_ok;

  shm_vol_pol_ref u_ref (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s8          (s8_item),
      .i_bank        (s8_bank),
      .i_costs       (u_dut.s8_costs),
      .i_sw_cmd      (u_dut.sw_cmd),
      .i_psalt_gen   (u_dut.psalt_gen),
      .i_cross       (u_dut.s8_cross),
      .i_row         (pol_row),
      .i_write       (u_dut.u_pol.s9_wr_nxt),
      .i_row_out     (u_dut.u_pol.row_nxt),
      .i_outcome     (u_dut.s8_outcome),
      .i_exceed      (u_dut.s8_exceed),
      .i_profile     (u_dut.s8_profile),
      .i_s9_estimate (u_dut.s9_estimate),
      .i_s9_rec      (u_dut.s9_rec),
      .i_s9_rec_valid(u_dut.s9_rec_valid),
      .i_s9_sw_done  (u_dut.pol_sw_done),
      .i_s9_sw_resp  (u_dut.pol_sw_resp),
      .o_bucket_ok   (ref_bucket_ok),
      .o_insert_ok   (ref_insert_ok),
      .o_overflow_ok (ref_overflow_ok),
      .o_sw_ok       (ref_sw_ok),
      .o_scan_ok     (ref_scan_ok),
      .o_other_ok    (ref_other_ok)
  );

  f_ref_bucket :
  assert property (@(posedge i_clk) !i_rst_n || ref_bucket_ok);

  f_ref_insert :
  assert property (@(posedge i_clk) !i_rst_n || ref_insert_ok);

  f_ref_overflow :
  assert property (@(posedge i_clk) !i_rst_n || ref_overflow_ok);

  f_ref_sw :
  assert property (@(posedge i_clk) !i_rst_n || ref_sw_ok);

  f_ref_scan :
  assert property (@(posedge i_clk) !i_rst_n || ref_scan_ok);

  f_ref_other :
  assert property (@(posedge i_clk) !i_rst_n || ref_other_ok);
`endif

`ifdef CHECK_RECORDS
  logic [POL_SETS-1:0][POL_WAYS-1:0] table_valid;
  logic record_entry_ok;
  logic record_pair_ok;

  always_comb begin
    for (int s = 0; s < POL_SETS; s++) begin
      for (int w = 0; w < POL_WAYS; w++) begin
        table_valid[s][w] = u_shadow.pol_table_r[s].way[w].valid;
      end
    end
  end

  shm_vol_record_chk u_record_chk (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (warm_cycle),
      .i_load_valid(table_valid),
      .i_wr_en     (u_dut.u_pol.u_ram.i_wr_en),
      .i_wr_set    (u_dut.u_pol.u_ram.i_wr_addr),
      .i_wr_row    (pol_row_t'(u_dut.u_pol.u_ram.i_wr_data)),
      .i_rec       (u_dut.s9_rec),
      .i_rec_valid (u_dut.s9_rec_valid),
      .i_lost      (u_dut.evt_lost),
      .i_evt_valid (event_tvalid),
      .i_evt_ready (i_m_axis_event_tready),
      .i_evt_data  (event_tdata),
      .o_entry_ok  (record_entry_ok),
      .o_pair_ok   (record_pair_ok)
  );

  f_record_entry :
  assert property (@(posedge i_clk) !i_rst_n || record_entry_ok);

  f_record_pair :
  assert property (@(posedge i_clk) !i_rst_n || record_pair_ok);
`endif

`ifdef CHECK_COMMIT
  logic [PIPE_LAST:1] stage_bank_ok;

  always_comb begin
    for (int k = 1; k <= PIPE_LAST; k++) begin
      stage_bank_ok[k] = !u_dut.stage[k].valid || (u_dut.stage[k].ctx.bank == stage_bank[k]);
    end
  end

  f_flip_idle :
  assert property (@(posedge i_clk) !i_rst_n || !bank_flip_busy);

  f_bank_held :
  assert property (@(posedge i_clk) !i_rst_n || !bank_changed);

  f_item_bank :
  assert property (@(posedge i_clk) !i_rst_n || (&stage_bank_ok));

  f_action_bank :
  assert property (@(posedge i_clk)
    !(i_rst_n && s10_hdr && (verdict_s10.action != ACT_PASS)) ||
    (verdict_s10.action == s10_actions[u_dut.outcome_s10_r.profile[PROFILE_SEL_W-1:0]]));
`endif

endmodule
