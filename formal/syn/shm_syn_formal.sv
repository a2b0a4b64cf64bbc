module shm_syn_formal
  import shm_syn_pkg::*;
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

  shm_syn_top u_dut (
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

  // fingerprints are only compared for equality, so eight values make every way of the table
  // match or differ
  localparam int FP_KEPT = 3;

  // millisecond times, timeouts and expiries are kept small. an expiry a few milliseconds ahead
  // or behind still reaches live, expired and refreshed entries alike.
  localparam int MS_KEPT = 6;
  localparam int EXPIRY_KEPT = MS_KEPT + 1;

  // reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) i_rst_n == started_r);

  // descriptor stream
  // a descriptor that is offered stays offered, unchanged, until it is taken
  logic              desc_held_r;
  logic [DESC_W-1:0] desc_data_r;

  always_ff @(posedge i_clk) begin
    desc_held_r <= i_rst_n && i_s_axis_desc_tvalid && !desc_tready;
    desc_data_r <= i_s_axis_desc_tdata;
  end

`ifndef CUT_FLOW
  assume property (@(posedge i_clk)
    !desc_held_r || (i_s_axis_desc_tvalid && (i_s_axis_desc_tdata == desc_data_r)));
`endif

`ifndef CUT_CONFIG
  // register bus
  // address and write channels hold their request until it is taken
  logic        aw_held_r;
  logic        w_held_r;
  logic        ar_held_r;
  logic [11:0] awaddr_r;
  logic [31:0] wdata_r;
  logic [ 3:0] wstrb_r;
  logic [11:0] araddr_r;

  always_ff @(posedge i_clk) begin
    aw_held_r <= i_rst_n && i_s_axi_cfg_awvalid && !axi_awready;
    w_held_r  <= i_rst_n && i_s_axi_cfg_wvalid && !axi_wready;
    ar_held_r <= i_rst_n && i_s_axi_cfg_arvalid && !axi_arready;
    awaddr_r  <= i_s_axi_cfg_awaddr;
    wdata_r   <= i_s_axi_cfg_wdata;
    wstrb_r   <= i_s_axi_cfg_wstrb;
    araddr_r  <= i_s_axi_cfg_araddr;
  end

  assume property (@(posedge i_clk)
    !aw_held_r || (i_s_axi_cfg_awvalid && (i_s_axi_cfg_awaddr == awaddr_r)));
  assume property (@(posedge i_clk)
    !w_held_r || (i_s_axi_cfg_wvalid && (i_s_axi_cfg_wdata == wdata_r) &&
                  (i_s_axi_cfg_wstrb == wstrb_r)));
  assume property (@(posedge i_clk)
    !ar_held_r || (i_s_axi_cfg_arvalid && (i_s_axi_cfg_araddr == araddr_r)));
`else
  // cut configuration
  // the .sby script cuts the banks, the active bank, the key, the slot and grace settings, the
  // clear request, the software command and the scan interval. the cut values keep the register
  // ranges that the flow table and the scanner rely on.
  assume property (@(posedge i_clk)
    (u_dut.u_flow.i_handshake_ms != '0) && (u_dut.u_flow.i_idle_ms != '0) &&
    (u_dut.u_flow.i_close_ms != '0));

  assume property (@(posedge i_clk)
    (u_dut.scan_interval >= SCAN_INTERVAL_W'(SCAN_INTERVAL_MIN)) &&
    (u_dut.scan_interval <= SCAN_INTERVAL_W'(SCAN_INTERVAL_MAX)));
`endif

`ifdef CUT_TIME
  // cut time base
  // the millisecond clock stays or moves on by one in every cycle and never goes back
  logic [MS_BITS-1:0] ms_r;

  always_ff @(posedge i_clk) begin
    ms_r <= u_dut.u_age.ms;
  end

  assume property (@(posedge i_clk)
    !started_r || (u_dut.u_age.ms == ms_r) || (u_dut.u_age.ms == ms_r + MS_BITS'(1)));
`endif

`ifdef CUT_CLASS
  // cut classification
  // the .sby script cuts the item info, message and tuple that leave shm_syn_class at s3. the
  // free info keeps the relations that classification guarantees for each kind of item.
  item_info_t class_info;
  item_kind_e class_kind;
  logic       class_in_row;
  logic       class_out_row;

  assign class_info = u_dut.u_class.s3_info_r;
  assign class_kind = u_dut.tag[STAGE_CLASS+2].kind;
  assign class_in_row = class_info.row inside {ROW_IN_SYN, ROW_IN_ACK, ROW_IN_RST, ROW_IN_OTHER};
  assign class_out_row = class_info.row inside {ROW_OUT_SYNACK, ROW_OUT_RST, ROW_OUT_OTHER};

  assume property (@(posedge i_clk)
    !(u_dut.class_valid && (class_kind == ITEM_HDR)) ||
    ((class_info.lookup == (class_info.row != ROW_NONE)) &&
     !(class_info.spoofed && class_info.lookup) &&
     (class_info.outbound == class_out_row) &&
     (class_info.mode != 2'd3) &&
     (class_info.lookup || (class_info.mode == MODE_BYPASS)) &&
     (class_info.mac_needed ==
      (class_in_row && (class_info.mode == MODE_PROTECT) &&
       (class_info.row inside {ROW_IN_SYN, ROW_IN_ACK}))) &&
     (!class_info.learning || class_info.lookup) &&
     ((class_info.row != ROW_IN_ACK) || class_info.ack_bearing) &&
     (class_info.sw_op == OP_NONE)));

  assume property (@(posedge i_clk)
    !(u_dut.class_valid && (class_kind == ITEM_SW)) ||
    (class_info.lookup && !class_info.mac_needed && !class_info.spoofed && !class_info.outbound &&
     (class_info.row == ROW_IN_SYN) && (class_info.mode == MODE_BYPASS) && !class_info.learning &&
     (class_info.sw_op inside {OP_INSERT, OP_DELETE, OP_READ})));

  assume property (@(posedge i_clk)
    !(u_dut.class_valid && (class_kind inside {ITEM_INIT, ITEM_SCAN})) || (class_info == '0));
`endif

`ifdef CUT_FLOW
  // cut flow table inputs
  // the .sby script cuts every input of shm_syn_flow, so any sequence of items enters at s17 and
  // the stages in front of it drop out. the items keep the relations that those stages give them:
  // each takes the millisecond clock of its cycle, which stays or moves on by one per cycle, and
  // its info at s19 agrees with its kind and with its lookup at s17.
  logic [MS_BITS-1:0] flow_ms_r;
  logic [MS_BITS-1:0] flow_ms;
  item_info_t flow_info;
  item_kind_e flow_kind;
  logic flow_in_row;
  logic flow_out_row;

  always_ff @(posedge i_clk) begin
    flow_ms_r <= flow_ms;
  end

  assume property (@(posedge i_clk) !started_r || (flow_ms == flow_ms_r) ||
                                    (flow_ms == flow_ms_r + MS_BITS'(1)));
  assume property (@(posedge i_clk) !u_dut.u_flow.i_valid || (u_dut.u_flow.i_ctx.ms == flow_ms));

  // initialization ended before the warm start
  assume property (@(posedge i_clk)
    !u_dut.u_flow.i_valid || (u_dut.u_flow.i_ctx.kind != ITEM_INIT));

  assign flow_info = u_dut.u_flow.i_info;
  assign flow_kind = u_dut.u_flow.u_pipe.s19_ctx_r.kind;
  assign flow_in_row = flow_info.row inside {ROW_IN_SYN, ROW_IN_ACK, ROW_IN_RST, ROW_IN_OTHER};
  assign flow_out_row = flow_info.row inside {ROW_OUT_SYNACK, ROW_OUT_RST, ROW_OUT_OTHER};

  assume property (@(posedge i_clk)
    !(u_dut.u_flow.s19_valid_r && (flow_kind == ITEM_HDR)) ||
    ((flow_info.lookup == u_dut.u_flow.u_pipe.s19_lookup_r) &&
     (flow_info.lookup == (flow_info.row != ROW_NONE)) &&
     !(flow_info.spoofed && flow_info.lookup) &&
     (flow_info.outbound == flow_out_row) &&
     (flow_info.mode != 2'd3) &&
     (flow_info.lookup || (flow_info.mode == MODE_BYPASS)) &&
     (flow_info.mac_needed ==
      (flow_in_row && (flow_info.mode == MODE_PROTECT) &&
       (flow_info.row inside {ROW_IN_SYN, ROW_IN_ACK}))) &&
     (!flow_info.learning || flow_info.lookup) &&
     ((flow_info.row != ROW_IN_ACK) || flow_info.ack_bearing) &&
     (flow_info.sw_op == OP_NONE)));

  assume property (@(posedge i_clk)
    !(u_dut.u_flow.s19_valid_r && (flow_kind == ITEM_SW)) ||
    (flow_info.lookup && u_dut.u_flow.u_pipe.s19_lookup_r && !flow_info.mac_needed &&
     !flow_info.spoofed && !flow_info.outbound && (flow_info.row == ROW_IN_SYN) &&
     (flow_info.mode == MODE_BYPASS) && !flow_info.learning &&
     (flow_info.sw_op inside {OP_INSERT, OP_DELETE, OP_READ})));

  assume property (@(posedge i_clk)
    !(u_dut.u_flow.s19_valid_r && (flow_kind inside {ITEM_INIT, ITEM_SCAN})) ||
    (flow_info == '0));
`endif

  // first cycle out of reset of a warm start
  logic warm_cycle;

  // table ports
  logic      [SUBTABLES-1:0]            wr_en;
  logic      [SUBTABLES-1:0][SET_W-1:0] wr_set;
  flow_row_t [SUBTABLES-1:0]            wr_row;

  assign wr_en  = u_dut.u_flow.ram_wr_en;
  assign wr_set = u_dut.u_flow.s21_set_r;
  assign wr_row = u_dut.u_flow.s21_row_r;

  // reference state
  logic      [SUBTABLES-1:0]                       ref_reads;
  logic      [SUBTABLES-1:0][SET_W-1:0]            ref_set;
  logic      [SUBTABLES-1:0][ FP_W-1:0]            ref_fp;
  flow_row_t [SUBTABLES-1:0]                       ref_row;
  logic      [SUBTABLES-1:0][ WAYS-1:0]            ref_match;
  logic      [SUBTABLES-1:0][ WAYS-1:0]            ref_live;
  logic      [SUBTABLES-1:0][ WAYS-1:0]            ref_refresh;
  logic                                            ref_hit;
  flow_entry_t                                     ref_hit_entry;
  logic                                            ref_full;
  logic                                            flows_once;
  logic                                            release_late;
  logic                                            release_lag;
  logic                                            records_ok;

  shm_syn_shadow u_shadow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_load         (warm_cycle),
      .i_wr_en        (wr_en),
      .i_wr_set       (wr_set),
      .i_wr_row       (wr_row),
      .i_rec          (u_dut.flow_rec),
      .i_rec_valid    (u_dut.flow_rec_valid),
      .i_s19_valid    (u_dut.u_flow.s19_valid_r),
      .i_s19_idle_ms  (u_dut.u_flow.i_idle_ms),
      .i_s19_close_ms (u_dut.u_flow.i_close_ms),
      .i_s20_valid    (u_dut.u_flow.s20_valid_r),
      .i_s20_kind     (u_dut.u_flow.s20_ctx_r.kind),
      .i_s20_lookup   (u_dut.u_flow.s20_info_r.lookup),
      .i_s20_maint_pos(u_dut.u_flow.s20_ctx_r.maint_pos),
      .i_s20_hash     (u_dut.u_flow.s20_hash_r),
      .i_s20_ms       (u_dut.u_flow.s20_ctx_r.ms),
      .i_ms           (u_dut.ms_now),
      .i_scan_interval(u_dut.scan_interval),
      .i_busy         (u_dut.hdr_accept || u_dut.sw_taken),
      .i_scan_due     (u_dut.u_age.u_sched.scan_due_r != '0),
      .i_evt_count    (u_dut.evt_count),
      .o_reads        (ref_reads),
      .o_set          (ref_set),
      .o_fp           (ref_fp),
      .o_row          (ref_row),
      .o_match        (ref_match),
      .o_live         (ref_live),
      .o_refresh      (ref_refresh),
      .o_hit          (ref_hit),
      .o_hit_entry    (ref_hit_entry),
      .o_full         (ref_full),
      .o_flows_once   (flows_once),
      .o_release_late (release_late),
      .o_release_lag  (release_lag),
      .o_records_ok   (records_ok)
  );

  // commit stage views
  logic s20_valid;
  logic s20_hdr;
  logic s20_lookup;
  item_info_t s20_info;
  logic [SUBTABLES-1:0][WAYS-1:0] hit_ways;

  assign s20_valid = u_dut.u_flow.s20_valid_r;
  assign s20_hdr = s20_valid && (u_dut.u_flow.s20_ctx_r.kind == ITEM_HDR);
  assign s20_info = u_dut.u_flow.s20_info_r;
  assign s20_lookup = s20_valid && s20_info.lookup &&
      (u_dut.u_flow.s20_ctx_r.kind inside {ITEM_HDR, ITEM_SW});
  assign hit_ways = u_dut.u_flow.u_commit.hit_ways;

  function automatic logic states_legal(flow_row_t row);
    logic legal;
    legal = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (row[w].valid) begin
        legal &= (row[w].phase != 2'd3);
        legal &= !((row[w].phase == PHASE_OPENING) &&
                   (row[w].learned || row[w].fin_in || row[w].fin_out));
        legal &= !((row[w].phase == PHASE_OPEN) && row[w].fin_in && row[w].fin_out);
      end
    end
    return legal;
  endfunction

  // no two valid ways of the table hold one flow. at the formal size every flow reads set 0 of
  // every sub-table, and its fingerprint is the same in all four.
  logic table_once;

  always_comb begin
    table_once = 1'b1;
    for (int a = 0; a < SUBTABLES * WAYS; a++) begin
      for (int b = a + 1; b < SUBTABLES * WAYS; b++) begin
        flow_entry_t entry_a;
        flow_entry_t entry_b;
        entry_a = u_shadow.table_r[a/WAYS][0][a%WAYS];
        entry_b = u_shadow.table_r[b/WAYS][0][b%WAYS];
        table_once &= !(entry_a.valid && entry_b.valid && (entry_a.fp == entry_b.fp));
      end
    end
  end

`ifdef WARM_START
  // warm start
  // the .sby script cuts the initialization counter and done flag, which are held at their final
  // values, so headers can enter one cycle after reset while the table keeps whatever it held
  localparam int INIT_COUNT_W = $clog2(SETS + STAGE_WRITE + 1);

  logic settled_r = 1'b0;
  logic warm_table;

  always_ff @(posedge i_clk) begin
    settled_r <= started_r;
  end

  assign warm_cycle = started_r && !settled_r;

  assume property (@(posedge i_clk) u_dut.u_age.init_done_r);
  assume property (@(posedge i_clk) u_dut.u_age.init_count_r == INIT_COUNT_W'(SETS + STAGE_WRITE));

  // table as the design keeps it, in the first cycle out of reset
  flow_row_t [SUBTABLES-1:0] warm_row;

  for (genvar t = 0; t < SUBTABLES; t++) begin : g_warm_row
    assign warm_row[t] = flow_row_t'(u_dut.u_flow.g_subtable[t].u_ram.g_flops.mem[0]);
  end

  always_comb begin
    warm_table = table_once;
    for (int t = 0; t < SUBTABLES; t++) begin
`ifndef ASSUME_FORWARD
      warm_table &= u_shadow.table_r[t][0] == warm_row[t];
`endif
      warm_table &= states_legal(u_shadow.table_r[t][0]);
`ifdef NARROW_DATA
      for (int w = 0; w < WAYS; w++) begin
        warm_table &= u_shadow.table_r[t][0][w].fp[FP_W-1:FP_KEPT] == '0;
        warm_table &= u_shadow.table_r[t][0][w].expiry[MS_BITS-1:EXPIRY_KEPT] == '0;
      end
`endif
    end
  end

  assume property (@(posedge i_clk) !warm_cycle || warm_table);
`else
  assign warm_cycle = 1'b0;
`endif

`ifdef NARROW_DATA
  assume property (@(posedge i_clk) u_dut.u_flow.i_flow_hash[HASH_W-1:FP_KEPT] == '0);
  assume property (@(posedge i_clk) u_dut.u_flow.i_ctx.ms[MS_BITS-1:MS_KEPT] == '0);
  assume property (@(posedge i_clk)
    (u_dut.u_flow.i_handshake_ms[TIMEOUT_W-1:MS_KEPT] == '0) &&
    (u_dut.u_flow.i_idle_ms[TIMEOUT_W-1:MS_KEPT] == '0) &&
    (u_dut.u_flow.i_close_ms[TIMEOUT_W-1:MS_KEPT] == '0));
`ifndef CUT_FLOW
  assume property (@(posedge i_clk) u_dut.u_age.ms[MS_BITS-1:MS_KEPT] == '0);
`endif
`endif

`ifdef ASSUME_FORWARD
  // the .sby script cuts the rows, valid bits, matches and figures that the commit stage works
  // from, and they are replaced by those of the sequential table, which syn_forward proves. the
  // valid bits are cut with the rows because they are formed in the same process, whose own
  // readers would otherwise still see the forwarded rows.
  logic forward_assumed;

  always_comb begin
    forward_assumed = 1'b1;
    for (int t = 0; t < SUBTABLES; t++) begin
      if (ref_reads[t]) begin
        forward_assumed &= u_dut.u_flow.u_commit.row[t] == ref_row[t];
      end
      for (int w = 0; w < WAYS; w++) begin
        forward_assumed &= u_dut.u_flow.u_commit.valid[t][w] == (ref_reads[t] && ref_row[t][w].valid);
        if (s20_lookup) begin
          forward_assumed &= u_dut.u_flow.u_commit.match[t][w] == ref_match[t][w];
        end
        forward_assumed &= u_dut.u_flow.u_commit.live[t][w] == ref_live[t][w];
        forward_assumed &= u_dut.u_flow.u_commit.refresh[t][w] == ref_refresh[t][w];
      end
    end
    if (s20_lookup && ref_hit && (ref_hit_entry.phase == PHASE_OPENING)) begin
      forward_assumed &= u_dut.u_flow.u_commit.u_decide.i_offset == s20_info.seq - ref_hit_entry.value;
      forward_assumed &= u_dut.u_flow.u_commit.u_decide.i_reset_value == ref_hit_entry.value + 32'd1;
      forward_assumed &= u_dut.u_flow.u_commit.u_decide.i_cookie_same ==
          (s20_info.cookie_rx == ref_hit_entry.value);
    end
  end

  assume property (@(posedge i_clk) !(i_rst_n && s20_valid) || forward_assumed);
`endif

`ifdef CHECK_FORWARD
  // the rows, matches and figures that the commit stage works from are those of the sequential
  // table, with the write of the item one ahead applied
  logic forward_rows_ok;
  logic forward_ways_ok;

  always_comb begin
    forward_rows_ok = 1'b1;
    forward_ways_ok = 1'b1;
    for (int t = 0; t < SUBTABLES; t++) begin
      if (ref_reads[t]) begin
        forward_rows_ok &= u_dut.u_flow.u_commit.row[t] == ref_row[t];
      end
      for (int w = 0; w < WAYS; w++) begin
        forward_ways_ok &= !s20_lookup || (u_dut.u_flow.u_commit.match[t][w] == ref_match[t][w]);
        forward_ways_ok &= u_dut.u_flow.u_commit.live[t][w] == ref_live[t][w];
        if (hit_ways[t][w]) begin
          forward_ways_ok &= u_dut.u_flow.u_commit.refresh[t][w] == ref_refresh[t][w];
        end
      end
    end
  end

`ifdef CHECK_FORWARD_ROWS
  f_forward_reads :
  assert property (@(posedge i_clk)
    !(i_rst_n && s20_valid) || (u_dut.u_flow.s20_reads_r == ref_reads));

  f_forward_rows :
  assert property (@(posedge i_clk) !(i_rst_n && s20_valid) || forward_rows_ok);

`endif

`ifdef CHECK_FORWARD_WAYS
  f_forward_ways :
  assert property (@(posedge i_clk) !(i_rst_n && s20_valid) || forward_ways_ok);

  f_forward_full :
  assert property (@(posedge i_clk)
    !(i_rst_n && s20_valid) || (u_dut.u_flow.u_commit.full == ref_full));

  // the figures prepared before the commit from the value of the flow's entry, which the state
  // table reads for an OPENING entry only
  f_forward_value :
  assert property (@(posedge i_clk)
    !(i_rst_n && s20_lookup && ref_hit && (ref_hit_entry.phase == PHASE_OPENING)) ||
    ((u_dut.u_flow.u_commit.u_decide.i_offset == s20_info.seq - ref_hit_entry.value) &&
     (u_dut.u_flow.u_commit.u_decide.i_reset_value == ref_hit_entry.value + 32'd1) &&
     (u_dut.u_flow.u_commit.u_decide.i_cookie_same == (s20_info.cookie_rx == ref_hit_entry.value))));
`endif
`endif

`ifdef CHECK_FLOWS
  f_flows_once :
  assert property (@(posedge i_clk) !i_rst_n || flows_once);

  f_table_once :
  assert property (@(posedge i_clk) !i_rst_n || table_once);
`endif

`ifdef CHECK_EXPIRY
  // a flow is found exactly when the sequential table holds it live at the item's own time
  f_hit_live :
  assert property (@(posedge i_clk)
    !(i_rst_n && s20_lookup) || (u_dut.u_flow.u_commit.hit == ref_hit));

  f_hit_entry :
  assert property (@(posedge i_clk)
    !(i_rst_n && s20_lookup && ref_hit) || (u_dut.u_flow.u_commit.hit_entry == ref_hit_entry));
`endif

`ifdef CHECK_SCHEDULE
  // scan visits at s0
  // after a scan op of a sub-table is injected, the next one of that sub-table follows within
  // SCAN_OPS scan intervals plus the wait for a free cycle, while the release premise holds.
  // reset counts as a visit of every sub-table, because the pass starts again at sub-table 0.
  localparam int BUSY_MAX = 15;
  localparam int SINCE_W = $clog2(SCAN_OPS * SCAN_INTERVAL_MAX + 64);

  logic [SUBTABLES-1:0] visit;
  logic [SUBTABLES-1:0] visit_late;
  logic [SUBTABLES-1:0][SINCE_W-1:0] since_r;
  logic [SUBTABLES-1:0] kept_r;
  logic [SUBTABLES-1:0][SCAN_INTERVAL_W-1:0] interval_r;

  always_comb begin
    for (int t = 0; t < SUBTABLES; t++) begin
      logic [SCAN_INTERVAL_W-1:0] interval;
      logic [SCAN_INTERVAL_W-1:0] gap;
      logic [SINCE_W+1:0] limit;
      visit[t] = u_dut.item_valid && (u_dut.age_ctx.kind == ITEM_SCAN) &&
          (u_dut.age_ctx.maint_pos[SCAN_POS_W-1-:SUB_W] == SUB_W'(t));
      interval = (u_dut.scan_interval > interval_r[t]) ? u_dut.scan_interval : interval_r[t];
      gap = (interval - SCAN_INTERVAL_W'(3) > SCAN_INTERVAL_W'(BUSY_MAX + 1)) ?
          SCAN_INTERVAL_W'(BUSY_MAX + 1) : interval - SCAN_INTERVAL_W'(3);
      limit = (SINCE_W + 2)'(SCAN_OPS) * (SINCE_W + 2)'(interval) + (SINCE_W + 2)'(gap) - 1;
      visit_late[t] = !visit[t] && kept_r[t] && u_shadow.premise &&
          ((SINCE_W + 2)'(since_r[t]) + 1 > limit);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < SUBTABLES; t++) begin
      if (!i_rst_n || visit[t]) begin
        since_r[t] <= '0;
        kept_r[t] <= 1'b1;
        interval_r[t] <= u_dut.scan_interval;
      end else begin
        since_r[t] <= (since_r[t] == '1) ? since_r[t] : since_r[t] + SINCE_W'(1);
        kept_r[t] <= kept_r[t] && u_shadow.premise;
        interval_r[t] <= (u_dut.scan_interval > interval_r[t]) ? u_dut.scan_interval : interval_r[t];
      end
    end
  end

  f_scan_visit :
  assert property (@(posedge i_clk) !i_rst_n || (visit_late == '0));
`endif

`ifdef CHECK_PIPE
  // every item reaches the commit stage 20 cycles after s0 with the kind, scan position and
  // millisecond time that it took there
  typedef struct packed {
    logic               valid;
    item_kind_e         kind;
    logic [SCAN_POS_W-1:0] maint_pos;
    logic [MS_BITS-1:0] ms;
  } s0_item_t;

  s0_item_t s0_item;
  s0_item_t [STAGE_COMMIT:1] s0_delay_r;

  always_comb begin
    s0_item.valid = u_dut.item_valid;
    s0_item.kind = u_dut.age_ctx.kind;
    s0_item.maint_pos = u_dut.age_ctx.maint_pos;
    s0_item.ms = u_dut.age_ctx.ms;
  end

  always_ff @(posedge i_clk) begin
    s0_delay_r[1] <= i_rst_n ? s0_item : '0;
    for (int k = 2; k <= STAGE_COMMIT; k++) begin
      s0_delay_r[k] <= i_rst_n ? s0_delay_r[k-1] : '0;
    end
  end

  f_pipe_valid :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_dut.u_flow.s20_valid_r == s0_delay_r[STAGE_COMMIT].valid));

  f_pipe_item :
  assert property (@(posedge i_clk)
    !(i_rst_n && u_dut.u_flow.s20_valid_r) ||
    ((u_dut.u_flow.s20_ctx_r.kind == s0_delay_r[STAGE_COMMIT].kind) &&
     (u_dut.u_flow.s20_ctx_r.maint_pos == s0_delay_r[STAGE_COMMIT].maint_pos) &&
     (u_dut.u_flow.s20_ctx_r.ms == s0_delay_r[STAGE_COMMIT].ms)));
`endif

`ifdef CHECK_SCAN
  // a scan op clears every way of its set that is valid and not live at its own time, by the
  // write at s21 in the next cycle
  logic s20_scan;
  logic [SUB_W-1:0] scan_subtable;
  logic [SUB_W-1:0] scan_subtable_r;
  logic [WAYS-1:0] scan_expired_r;
  logic scan_cleared;

  assign s20_scan = s20_valid && (u_dut.u_flow.s20_ctx_r.kind == ITEM_SCAN);
  assign scan_subtable = u_dut.u_flow.s20_ctx_r.maint_pos[SCAN_POS_W-1-:SUB_W];

  always_ff @(posedge i_clk) begin
    scan_subtable_r <= scan_subtable;
    for (int w = 0; w < WAYS; w++) begin
      scan_expired_r[w] <= i_rst_n && s20_scan && ref_row[scan_subtable][w].valid &&
          !ref_live[scan_subtable][w];
    end
  end

  always_comb begin
    scan_cleared = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (scan_expired_r[w]) begin
        scan_cleared &= wr_en[scan_subtable_r] && !wr_row[scan_subtable_r][w].valid;
      end
    end
  end

  f_scan_clears :
  assert property (@(posedge i_clk) !i_rst_n || scan_cleared);
`endif

`ifdef CHECK_RECORDS
  f_records_pair :
  assert property (@(posedge i_clk) !i_rst_n || records_ok);
`endif

endmodule
