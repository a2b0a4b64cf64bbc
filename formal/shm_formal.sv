module shm_formal
  import shm_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_s_axis_desc_tvalid,
  input logic [   DESC_W-1:0] i_s_axis_desc_tdata,
  input logic [         63:0] i_time_ns,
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

  shm_top u_dut (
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

  // reset in the first cycle only
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assume property (@(posedge i_clk) i_rst_n == started_r);

  // the .sby scripts cut the key and hash networks, so their outputs are free within the set ranges
  assume property (@(posedge i_clk) u_dut.hash_out.bl_set <= BL_SET_W'(BL_SETS - 1));
  assume property (@(posedge i_clk) u_dut.hash_out.bl_other_set <= BL_SET_W'(BL_SETS - 1));

  // internal views
  item_t s8_item;
  item_t s10_item;
  verdict_t verdict_out;
  verdict_t verdict_s10;
  logic s8_sk_reads;
  logic s8_bl_reads;
  logic s10_hdr;
  logic s8_skips;

  assign s8_item = u_dut.stage[8];
  assign s10_item = u_dut.stage[10];
  assign verdict_out = verdict_t'(verdict_tdata);
  assign verdict_s10 = u_dut.verdict_s10;
  assign s8_sk_reads = s8_item.valid && s8_item.sk_read;
  assign s8_bl_reads = u_dut.u_bl.s8_hdr || u_dut.u_bl.s8_scan || u_dut.u_bl.s8_sw_insert ||
      u_dut.u_bl.s8_sw_delete || u_dut.u_bl.s8_sw_read;
  assign s10_hdr = s10_item.valid && (s10_item.ctx.kind == ITEM_HDR);
  assign s8_skips = s8_item.valid && (s8_item.ctx.kind == ITEM_HDR) && !s8_item.sk_read;

  // reference state
  sk_row_t sk_row;
  bl_row_t bl_row;
  logic s8_live;
  logic s10_live;
  sk_outcome_e sk_outcome;
  logic sk_insert_req;
  logic sk_retry;
  logic sk_decision_ok;
  logic sk_write_ok;
  logic [SEQ_W-1:0] sent_seq;
  logic [7:0] owed;
  logic release_late;
  logic release_lag;
  logic bank_flip_busy;
  action_e s10_action;
  logic [CNT_W-1:0] s8_threshold;

  shm_shadow u_shadow (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_hdr_accept    (u_dut.hdr_accept),
    .i_verdict_valid (verdict_tvalid),
    .i_verdict_ready (i_m_axis_verdict_tready),
    .i_sk_wr_en      (u_dut.u_sketch.u_ram.i_wr_en),
    .i_sk_wr_set     (u_dut.u_sketch.u_ram.i_wr_addr),
    .i_sk_wr_row     (sk_set_t'(u_dut.u_sketch.u_ram.i_wr_data)),
    .i_bl_wr_en      (u_dut.u_bl.u_ram.i_wr_en),
    .i_bl_wr_set     (u_dut.u_bl.u_ram.i_wr_addr),
    .i_bl_wr_row     (bl_row_t'(u_dut.u_bl.u_ram.i_wr_data)),
    .i_s8_hdr        (u_dut.u_bl.s8_hdr),
    .i_s8_sk_set     (s8_item.hash.sk_set),
    .i_s8_bl_set     (s8_item.hash.bl_set),
    .i_s8_key        (s8_item.key),
    .i_s8_other_set  (s8_item.hash.bl_other_set),
    .i_s8_other_key  (s8_item.other_key),
    .i_s8_ms         (s8_item.ctx.ms),
    .i_s8            (s8_item),
    .i_sw_cmd        (u_dut.sw_cmd),
    .i_s8_listed     (u_dut.s8_listed),
    .i_s8_can_insert (u_dut.s8_can_insert),
    .i_s8_threshold  (u_dut.s8_threshold),
    .i_s8_counts     (u_dut.u_sketch.counts),
    .i_s8_wr_en      (u_dut.u_sketch.wr_en_nxt),
    .i_s8_wr_set     (u_dut.u_sketch.wr_nxt.set),
    .i_s8_wr_row     ({u_dut.u_sketch.wr_nxt.claim, u_dut.u_sketch.wr_nxt.row}),
    .i_ms            (u_dut.ms_now),
    .i_scan_interval (u_dut.bank_cfg[u_dut.active_bank].scan_interval),
    .i_sw_take       (u_dut.sw_take),
    .i_scan_short    (u_dut.inject && (u_dut.age_ctx.kind == ITEM_SCAN) && !u_dut.age_ctx.scan_bl),
    .i_bank          (u_dut.active_bank),
    .i_bank_inflight (u_dut.bank_inflight),
    .i_action        (u_dut.bank_cfg[u_dut.active_bank].action),
    .i_threshold     (u_dut.bank_cfg[u_dut.active_bank].threshold),
    .o_sk_row        (sk_row),
    .o_bl_row        (bl_row),
    .o_s8_live       (s8_live),
    .o_s10_live      (s10_live),
    .o_sk_outcome    (sk_outcome),
    .o_sk_insert_req (sk_insert_req),
    .o_sk_retry      (sk_retry),
    .o_sk_decision_ok(sk_decision_ok),
    .o_sk_write_ok   (sk_write_ok),
    .o_sent_seq      (sent_seq),
    .o_owed          (owed),
    .o_release_late  (release_late),
    .o_release_lag   (release_lag),
    .o_bank_flip_busy(bank_flip_busy),
    .o_s10_action    (s10_action),
    .o_s8_threshold  (s8_threshold)
  );

  function automatic logic counts_match(sk_row_t row, sk_counts_t counts);
    logic match;
    match = 1'b1;
    for (int w = 0; w < SK_WAYS; w++) begin
      match &= counts[w] == CNT_W'($countones(row[w].bitmap));
    end
    return match;
  endfunction

  function automatic logic keys_unique(bl_row_t row);
    logic unique_keys;
    unique_keys = 1'b1;
    for (int a = 0; a < BL_WAYS; a++) begin
      for (int b = a + 1; b < BL_WAYS; b++) begin
        unique_keys &= !(row[a].valid && row[b].valid && (row[a].key == row[b].key));
      end
    end
    return unique_keys;
  endfunction

  // the scanner releases an entry long before its expiry is 2^30 ms past, so no entry is near the
  // point where the signed compare wraps and it would read as live again
  function automatic logic expiry_kept(bl_row_t row, logic [MS_BITS-1:0] now);
    logic kept;
    logic [31:0] diff;
    kept = 1'b1;
    for (int w = 0; w < BL_WAYS; w++) begin
      diff = row[w].expiry - now;
      kept &= !row[w].valid || !(diff[31] && !diff[30]);
    end
    return kept;
  endfunction

  // with the pass ages at zero every valid slot is younger than 128 windows, and no two held
  // slots of a row share a fingerprint
  function automatic logic sketch_kept(sk_row_t row, logic [STAMP_BITS-1:0] epoch);
    logic kept;
    logic [SK_WAYS-1:0] held;
    kept = 1'b1;
    for (int w = 0; w < SK_WAYS; w++) begin
      kept &= !row[w].valid || ((epoch - row[w].stamp) < STAMP_BITS'(STAMP_AGE_LIMIT));
      held[w] = row[w].valid && (row[w].reported || (row[w].stamp == epoch));
    end
    return kept && !((&held) && (row[0].fp == row[1].fp));
  endfunction

`ifdef WARM_START
  // warm start
  // the .sby script cuts the initialization counter, which is then held at its final value, so
  // headers can enter one cycle after reset while the tables keep whatever they held
  localparam int INIT_END = SK_SETS + PIPE_LAST;
  localparam int INIT_COUNT_W = $clog2(INIT_END + 1);

  logic settled_r = 1'b0;
  logic warm_tables;

  always_ff @(posedge i_clk) begin
    settled_r <= started_r;
  end

  assume property (@(posedge i_clk) u_dut.u_age.init_done_r);
  assume property (@(posedge i_clk) u_dut.u_age.init_count_r == INIT_COUNT_W'(INIT_END));

  // tables as the design keeps them, in the first cycle out of reset
  always_comb begin
    warm_tables = 1'b1;
    for (int s = 0; s < SK_SETS; s++) begin
      warm_tables &= u_shadow.sk_table_r[s] == u_dut.u_sketch.u_ram.g_flops.mem[s];
      warm_tables &= sketch_kept(u_dut.u_sketch.u_ram.g_flops.mem[s],
                                 u_dut.epoch_now[STAMP_BITS-1:0]);
    end
    for (int s = 0; s < BL_SETS; s++) begin
      warm_tables &= u_shadow.bl_table_r[s] == u_dut.u_bl.u_ram.g_flops.mem[s];
      warm_tables &= u_dut.u_bl.u_ram_other.g_flops.mem[s] == u_dut.u_bl.u_ram.g_flops.mem[s];
      warm_tables &= keys_unique(u_dut.u_bl.u_ram.g_flops.mem[s]);
      warm_tables &= expiry_kept(u_dut.u_bl.u_ram.g_flops.mem[s], u_dut.ms_now);
    end
  end

  assume property (@(posedge i_clk) !(started_r && !settled_r) || warm_tables);

`ifdef NARROW_DATA
  // keys and fingerprints are only compared for equality, so a few values of each are enough
  // to make every way of a row match or differ
  localparam int KEY_KEPT = 3;
  localparam int FP_KEPT = 2;

  logic narrow_tables;
  sk_row_t narrow_sk_row;
  bl_row_t narrow_bl_row;

  always_comb begin
    narrow_tables = 1'b1;
    for (int s = 0; s < SK_SETS; s++) begin
      narrow_sk_row = sk_row_t'(u_dut.u_sketch.u_ram.g_flops.mem[s]);
      for (int w = 0; w < SK_WAYS; w++) begin
        narrow_tables &= narrow_sk_row[w].fp[FP_BITS-1:FP_KEPT] == '0;
      end
    end
    for (int s = 0; s < BL_SETS; s++) begin
      narrow_bl_row = bl_row_t'(u_dut.u_bl.u_ram.g_flops.mem[s]);
      for (int w = 0; w < BL_WAYS; w++) begin
        narrow_tables &= narrow_bl_row[w].key[KEY_BITS-1:KEY_KEPT] == '0;
      end
    end
  end

  assume property (@(posedge i_clk) !(started_r && !settled_r) || narrow_tables);
  assume property (@(posedge i_clk) u_dut.key_out[KEY_BITS-1:KEY_KEPT] == '0);
  assume property (@(posedge i_clk) u_dut.other_key_out[KEY_BITS-1:KEY_KEPT] == '0);
  assume property (@(posedge i_clk) u_dut.sw_cmd.key[KEY_BITS-1:KEY_KEPT] == '0);
  assume property (@(posedge i_clk) u_dut.hash_out.fp[FP_BITS-1:FP_KEPT] == '0);
`endif
`else
  // initialization writes end before the input opens
  f_init_order :
  assert property (@(posedge i_clk)
    !(i_rst_n && u_dut.init_done) || (u_dut.u_age.init_count_r >= SK_SETS));
`endif

`ifdef CHECK_FORWARD
  f_sketch_row :
  assert property (@(posedge i_clk) !(i_rst_n && s8_sk_reads) || (u_dut.u_sketch.row == sk_row));

  f_sketch_counts :
  assert property (@(posedge i_clk)
    !(i_rst_n && s8_sk_reads) || counts_match(u_dut.u_sketch.row, u_dut.u_sketch.counts));

  // the script cuts the blacklist outcomes, which the blkey and expiry groups check. a header that
  // skipped the sketch read must still be listed at s8, which f_skip_listed states.
  assume property (@(posedge i_clk) !(i_rst_n && s8_skips) || u_dut.s8_listed);

  f_sketch_outcome :
  assert property (@(posedge i_clk)
    !i_rst_n || ((u_dut.s8_outcome == sk_outcome) && (u_dut.s8_insert_req == sk_insert_req) &&
                 (u_dut.s8_retry == sk_retry)));

  f_sketch_decision :
  assert property (@(posedge i_clk) !i_rst_n || sk_decision_ok);

  f_sketch_write :
  assert property (@(posedge i_clk) !i_rst_n || sk_write_ok);
`endif

`ifdef REACH
  // reachability of four sketch cases at each forwarding distance, run by hand as a bounded check
  // that is expected to fail
  localparam int REACH_CASE = `REACH;

  logic [3:0] s7_match_r;
  logic [4:0] distance;
  logic reported_restamp;
  logic held_victim;
  logic admitted_miss;
  logic miss_refused;
  logic established_replaced;
  logic [19:0] reached;

  always_ff @(posedge i_clk) begin
    s7_match_r <= u_dut.u_sketch.s7_match;
  end

  assign distance = {s7_match_r, u_dut.u_sketch.hop};
  assign reported_restamp = u_shadow.hdr_active && (|u_shadow.hit) &&
      sk_row[u_shadow.hit_way].reported && !u_dut.s8_can_insert &&
      (sk_row[u_shadow.hit_way].stamp != s8_item.ctx.epoch);
  assign held_victim = u_shadow.hdr_active && s8_item.counted && !(|u_shadow.hit) &&
      s8_item.hash.admit && u_shadow.held[0];
  assign admitted_miss = u_shadow.hdr_active && s8_item.counted && !(|u_shadow.hit) &&
      s8_item.hash.admit && (&u_shadow.held) && !(&u_shadow.held_reported);
  assign miss_refused = admitted_miss && u_shadow.refused;
  assign established_replaced = admitted_miss && !u_shadow.refused &&
      (&u_shadow.established) && !u_shadow.active[u_shadow.candidate];
  assign reached = {
    distance & {5{established_replaced}},
    distance & {5{miss_refused}},
    distance & {5{held_victim}},
    distance & {5{reported_restamp}}
  };

  r_case :
  assert property (@(posedge i_clk) !(i_rst_n && s8_sk_reads && reached[REACH_CASE]));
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
    !i_rst_n || (u_dut.u_verdict.u_vfifo.wr_ptr_r == FIFO_PW'(u_dut.u_verdict.u_vfifo.rd_ptr_r + FIFO_PW'(u_dut.u_verdict.vfifo_count))));
`endif

`ifdef CHECK_BLKEY
  f_blacklist_row :
  assert property (@(posedge i_clk) !(i_rst_n && s8_bl_reads) || (u_dut.u_bl.s8_row == bl_row));

  f_keys_unique :
  assert property (@(posedge i_clk)
    !(i_rst_n && u_dut.u_bl.ram_wr_en) || keys_unique(u_dut.u_bl.s9_row_r));
`endif

`ifdef CHECK_SKIP
  f_skip_listed :
  assert property (@(posedge i_clk) !(i_rst_n && s8_skips) || u_dut.s8_listed);
`endif

`ifdef CHECK_EXPIRY
  f_listed_live :
  assert property (@(posedge i_clk) !(i_rst_n && u_dut.s8_listed) || s8_live);

  f_live_listed :
  assert property (@(posedge i_clk) !(i_rst_n && s8_live) || u_dut.s8_listed);

  f_verdict_listed :
  assert property (@(posedge i_clk)
    !(i_rst_n && s10_hdr && (verdict_s10.reason == RSN_LISTED)) || s10_live);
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

`ifdef CHECK_COMMIT
  f_flip_idle :
  assert property (@(posedge i_clk) !i_rst_n || !bank_flip_busy);

  f_action_bank :
  assert property (@(posedge i_clk)
    !(i_rst_n && s10_hdr && (verdict_s10.action != ACT_PASS)) || (verdict_s10.action == s10_action));

  f_threshold_bank :
  assert property (@(posedge i_clk)
    !(i_rst_n && s8_item.valid) || (u_dut.s8_threshold == s8_threshold));
`endif

endmodule
