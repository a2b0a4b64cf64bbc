module shm_top
  import shm_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // descriptors
    input  logic                 i_s_axis_desc_tvalid,
    output logic                 o_s_axis_desc_tready,
    input  logic [   DESC_W-1:0] i_s_axis_desc_tdata,
    // time base
    input  logic [TIME_BITS-1:0] i_time_ns,
    // verdicts
    output logic                 o_m_axis_verdict_tvalid,
    input  logic                 i_m_axis_verdict_tready,
    output logic [VERDICT_W-1:0] o_m_axis_verdict_tdata,
    // events
    output logic                 o_m_axis_event_tvalid,
    input  logic                 i_m_axis_event_tready,
    output logic [  EVENT_W-1:0] o_m_axis_event_tdata,
    // registers
    input  logic                 i_s_axi_cfg_awvalid,
    output logic                 o_s_axi_cfg_awready,
    input  logic [         11:0] i_s_axi_cfg_awaddr,
    input  logic [          2:0] i_s_axi_cfg_awprot,
    input  logic                 i_s_axi_cfg_wvalid,
    output logic                 o_s_axi_cfg_wready,
    input  logic [         31:0] i_s_axi_cfg_wdata,
    input  logic [          3:0] i_s_axi_cfg_wstrb,
    output logic                 o_s_axi_cfg_bvalid,
    input  logic                 i_s_axi_cfg_bready,
    output logic [          1:0] o_s_axi_cfg_bresp,
    input  logic                 i_s_axi_cfg_arvalid,
    output logic                 o_s_axi_cfg_arready,
    input  logic [         11:0] i_s_axi_cfg_araddr,
    input  logic [          2:0] i_s_axi_cfg_arprot,
    output logic                 o_s_axi_cfg_rvalid,
    input  logic                 i_s_axi_cfg_rready,
    output logic [         31:0] o_s_axi_cfg_rdata,
    output logic [          1:0] o_s_axi_cfg_rresp
);

  localparam int INFLIGHT_W = $clog2(PIPE_LAST + 1);

  // unit connections
  cfg_bank_t   [    CFG_BANKS-1:0]             bank_cfg;
  logic                                        active_bank;
  logic        [    CFG_BANKS-1:0]             bank_inflight;
  logic                                        mode_armed;
  logic        [       WSALTS-1:0][SALT_W-1:0] wsalt;
  logic                                        wsalt_sel;
  logic        [       SALT_W-1:0]             bsalt;
  logic        [  BSALT_GEN_W-1:0]             bsalt_gen;
  logic                                        sw_pending;
  sw_cmd_t                                     sw_cmd;
  logic                                        sw_take;
  logic                                        sw_done;
  sw_resp_t                                    sw_resp;

  logic                                        init_done;
  logic                                        inject;
  item_ctx_t                                   age_ctx;
  logic                                        ms_tick;
  logic                                        window_end;
  logic        [      MS_BITS-1:0]             ms_now;
  logic        [   EPOCH_BITS-1:0]             epoch_now;
  logic                                        scan_wait;
  logic                                        time_step;
  logic                                        overdue;

  logic        [     KEY_BITS-1:0]             key_out;
  logic        [     KEY_BITS-1:0]             other_key_out;
  logic        [      FIELD_W-1:0]             field_out;
  logic                                        counted_out;
  hash_t                                       hash_out;

  logic                                        s4_listed;
  logic                                        s8_listed;
  logic                                        s8_can_insert;
  logic                                        s8_insert_req;
  logic                                        s8_retry;
  logic                                        s8_insert_done;
  sk_outcome_e                                 s8_outcome;
  record_t     [RECS_PER_ITEM-1:0]             s9_rec;
  logic        [RECS_PER_ITEM-1:0]             s9_rec_valid;
  logic                                        bl_sw_done;
  sw_resp_t                                    bl_sw_resp;
  logic                                        sk_sw_done;
  sw_resp_t                                    sk_sw_resp;
  logic        [     BL_OCC_W-1:0]             bl_occupancy;
  logic                                        bl_hdr_store;
  logic                                        bl_sw_store;

  logic        [  EVT_COUNT_W-1:0]             evt_count;
  logic                                        event_tvalid;
  logic                                        axi_awready;
  logic                                        axi_wready;
  logic                                        axi_bvalid;
  logic                                        axi_arready;
  logic                                        axi_rvalid;
  logic        [   EVT_LOST_W-1:0]             evt_lost;

  // pipeline registers
  logic        [      PIPE_LAST:1]             valid_r;
  // packed, so synthesis keeps the stages in flops instead of inferring one memory
  item_t       [      PIPE_LAST:1]             pipe_r;
  item_t                                       s0_item;
  item_t                                       stage          [1:PIPE_LAST];
  item_t                                       stage_in       [1:PIPE_LAST];
  desc_t                                       desc_r;
  logic        [      FIELD_W-1:0]             field_r;

  // outcome carried from S8 to the verdict
  typedef struct packed {
    logic        listed;
    logic        insert_done;
    sk_outcome_e outcome;
  } outcome_t;

  outcome_t                  outcome_s9_r;
  outcome_t                  outcome_s10_r;
  verdict_t                  verdict_s10;
  verdict_t                  verdict_s11_r;

  // input and verdict flow control
  logic                      hdr_accept;
  logic     [     SEQ_W-1:0] seq_r;
  logic     [INFLIGHT_W-1:0] hdr_inflight;
  logic                      s11_verdict_valid;
  logic                      bl_delete_inflight;

  // accept
  assign hdr_accept = i_s_axis_desc_tvalid && o_s_axis_desc_tready;

  always_comb begin
    hdr_inflight = '0;
    for (int k = 1; k <= PIPE_LAST; k++) begin
      hdr_inflight += INFLIGHT_W'(stage[k].valid && (stage[k].ctx.kind == ITEM_HDR));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (hdr_accept) begin
      seq_r <= seq_r + 1'b1;
    end
  end

  // s0 item
  always_comb begin
    s0_item               = '0;
    s0_item.valid         = hdr_accept || inject;
    s0_item.ctx           = age_ctx;
    s0_item.ctx.bank      = active_bank;
    s0_item.ctx.wsalt_sel = wsalt_sel;
    s0_item.ctx.bsalt_gen = bsalt_gen;
    s0_item.ctx.seq       = hdr_accept ? seq_r : '0;
  end

  always_ff @(posedge i_clk) begin
    if (hdr_accept) begin
      desc_r <= desc_t'(i_s_axis_desc_tdata);
    end
  end

  // stage views
  always_comb begin
    for (int k = 1; k <= PIPE_LAST; k++) begin
      stage[k]       = pipe_r[k];
      stage[k].valid = valid_r[k];
    end
  end

  // s1 key
  shm_key u_key (
      .i_desc       (desc_r),
      .i_v4_prefix24(bank_cfg[stage[1].ctx.bank].v4_prefix24),
      .i_v6_fold128 (bank_cfg[stage[1].ctx.bank].v6_fold128),
      .i_field      (bank_cfg[stage[1].ctx.bank].field),
      .o_key        (key_out),
      .o_other_key  (other_key_out),
      .o_field      (field_out),
      .o_counted    (counted_out)
  );

  always_ff @(posedge i_clk) begin
    if (stage[1].valid) begin
      field_r <= field_out;
    end
  end

  // s2 hashes
  shm_hash u_hash (
      .i_key(stage[2].key),
      .i_other_key(stage[2].other_key),
      .i_field(field_r),
      .i_wsalt(wsalt[stage[2].ctx.wsalt_sel]),
      .i_bsalt(bsalt),
      .o_hash(hash_out)
  );

  // s4 sketch read decision
  always_comb begin
    bl_delete_inflight = s0_item.valid && (s0_item.ctx.kind == ITEM_SW) && (sw_cmd.op == OP_BL_DELETE);
    for (int k = 1; k <= 9; k++) begin
      if (stage[k].valid && (stage[k].ctx.kind == ITEM_SW)) begin
        bl_delete_inflight = bl_delete_inflight || (sw_cmd.op == OP_BL_DELETE);
      end
    end
  end

  function automatic logic sketch_op(sw_op_e op);
    return (op == OP_SK_INSERT) || (op == OP_SK_DELETE) || (op == OP_SK_READ);
  endfunction

  // stage inputs
  always_comb begin
    stage_in[1] = s0_item;
    for (int k = 2; k <= PIPE_LAST; k++) begin
      stage_in[k] = stage[k-1];
    end

    case (stage[1].ctx.kind)
      ITEM_HDR: begin
        stage_in[2].key       = key_out;
        stage_in[2].other_key = other_key_out;
        stage_in[2].counted   = counted_out;
      end
      ITEM_SW: stage_in[2].key = sw_cmd.key;
      default: ;
    endcase

    if ((stage[2].ctx.kind == ITEM_HDR) || (stage[2].ctx.kind == ITEM_SW)) begin
      stage_in[3].hash = hash_out;
    end else begin
      stage_in[3].hash        = '0;
      stage_in[3].hash.sk_set = stage[2].ctx.maint_sk_set;
      stage_in[3].hash.bl_set = stage[2].ctx.maint_bl_set;
    end

    case (stage[4].ctx.kind)
      ITEM_HDR:  stage_in[5].sk_read = !(s4_listed && !bl_delete_inflight);
      ITEM_SW:   stage_in[5].sk_read = sketch_op(sw_cmd.op);
      ITEM_SCAN: stage_in[5].sk_read = stage[4].ctx.scan_sk;
      default:   stage_in[5].sk_read = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int k = 1; k <= PIPE_LAST; k++) begin
        valid_r[k] <= stage_in[k].valid;
      end
    end
  end

  // data registers load only behind a valid item
  always_ff @(posedge i_clk) begin
    for (int k = 1; k <= PIPE_LAST; k++) begin
      if (stage_in[k].valid) begin
        pipe_r[k] <= stage_in[k];
      end
    end
  end

  always_comb begin
    bank_inflight = '0;
    for (int k = 1; k <= PIPE_LAST; k++) begin
      if (stage[k].valid) begin
        bank_inflight[stage[k].ctx.bank] = 1'b1;
      end
    end
  end

  // tables
  logic [BLOCK_MS_BITS-1:0] s8_block_ms;
  logic [CNT_W-1:0] s7_threshold;
  logic [CNT_W-1:0] s8_threshold;

  assign s8_block_ms  = bank_cfg[stage[8].ctx.bank].block_ms;
  assign s7_threshold = bank_cfg[stage[7].ctx.bank].threshold[CNT_W-1:0];
  assign s8_threshold = bank_cfg[stage[8].ctx.bank].threshold[CNT_W-1:0];

  shm_bl u_bl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s3            (stage[3]),
      .i_s4            (stage[4]),
      .i_s5            (stage[5]),
      .i_s6            (stage[6]),
      .i_s7            (stage[7]),
      .i_s8            (stage[8]),
      .i_s8_block_ms   (s8_block_ms),
      .i_sw_cmd        (sw_cmd),
      .i_bsalt_gen     (bsalt_gen),
      .o_s4_listed     (s4_listed),
      .o_s8_listed     (s8_listed),
      .o_s8_can_insert (s8_can_insert),
      .i_s8_insert_req (s8_insert_req),
      .i_s8_retry      (s8_retry),
      .o_s8_insert_done(s8_insert_done),
      .o_s9_rec        (s9_rec),
      .o_s9_rec_valid  (s9_rec_valid),
      .o_s9_sw_done    (bl_sw_done),
      .o_s9_sw_resp    (bl_sw_resp),
      .o_occupancy     (bl_occupancy),
      .o_s8_hdr_store  (bl_hdr_store),
      .o_s8_sw_store   (bl_sw_store)
  );

  shm_sketch u_sketch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s4           (stage[4]),
      .i_s5           (stage[5]),
      .i_s6           (stage[6]),
      .i_s7           (stage[7]),
      .i_s8           (stage[8]),
      .i_s7_threshold (s7_threshold),
      .i_s8_threshold (s8_threshold),
      .i_sw_cmd       (sw_cmd),
      .i_s8_listed    (s8_listed),
      .i_s8_can_insert(s8_can_insert),
      .o_s8_outcome   (s8_outcome),
      .o_s8_insert_req(s8_insert_req),
      .o_s8_retry     (s8_retry),
      .o_s9_sw_done   (sk_sw_done),
      .o_s9_sw_resp   (sk_sw_resp)
  );

  assign sw_done = bl_sw_done || sk_sw_done;
  assign sw_resp = bl_sw_done ? bl_sw_resp : sk_sw_resp;

  // outcome to verdict
  always_ff @(posedge i_clk) begin
    if (stage[8].valid) begin
      outcome_s9_r.listed      <= s8_listed;
      outcome_s9_r.insert_done <= s8_insert_done;
      outcome_s9_r.outcome     <= s8_outcome;
    end
    if (stage[9].valid) begin
      outcome_s10_r <= outcome_s9_r;
    end
  end

  // s10 verdict encode
  always_comb begin
    action_e block_action;
    block_action       = bank_cfg[stage[10].ctx.bank].action;
    verdict_s10.seq    = stage[10].ctx.seq;
    verdict_s10.action = ACT_PASS;
    verdict_s10.reason = RSN_COUNTED;
    if (outcome_s10_r.listed) begin
      verdict_s10.action = block_action;
      verdict_s10.reason = RSN_LISTED;
    end else if (!stage[10].counted && (outcome_s10_r.outcome != SK_REPORTED)) begin
      verdict_s10.reason = RSN_NOT_COUNTED;
    end else begin
      case (outcome_s10_r.outcome)
        SK_UNTRACKED: verdict_s10.reason = RSN_UNTRACKED;
        SK_CROSSING: begin
          verdict_s10.action = block_action;
          verdict_s10.reason = outcome_s10_r.insert_done ? RSN_CROSSING : RSN_REFUSED;
        end
        SK_REPORTED: begin
          verdict_s10.action = block_action;
          verdict_s10.reason = outcome_s10_r.insert_done ? RSN_CROSSING : RSN_REPORTED;
        end
        default: verdict_s10.reason = RSN_COUNTED;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage[10].valid) begin
      verdict_s11_r <= verdict_s10;
    end
  end

  // s11 verdict out and input credit
  assign s11_verdict_valid = stage[11].valid && (stage[11].ctx.kind == ITEM_HDR);

  shm_verdict_out #(
      .DEPTH     (VFIFO_DEPTH),
      .WIDTH     (VERDICT_W),
      .INFLIGHT_W(INFLIGHT_W)
  ) u_verdict (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_init_done            (init_done),
      .i_hdr_inflight         (hdr_inflight),
      .o_s_axis_desc_tready   (o_s_axis_desc_tready),
      .i_verdict_valid        (s11_verdict_valid),
      .i_verdict              (verdict_s11_r),
      .o_m_axis_verdict_tvalid(o_m_axis_verdict_tvalid),
      .i_m_axis_verdict_tready(i_m_axis_verdict_tready),
      .o_m_axis_verdict_tdata (o_m_axis_verdict_tdata)
  );

  // events
  shm_evt #(
      .WIDTH(EVENT_W),
      .DEPTH(EFIFO_DEPTH),
      .LANES(RECS_PER_ITEM)
  ) u_evt (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_rec                (s9_rec),
      .i_rec_valid          (s9_rec_valid),
      .o_m_axis_event_tvalid(event_tvalid),
      .i_m_axis_event_tready(i_m_axis_event_tready),
      .o_m_axis_event_tdata (o_m_axis_event_tdata),
      .o_count              (evt_count),
      .o_lost               (evt_lost)
  );

  assign o_m_axis_event_tvalid = i_rst_n && event_tvalid;

  // time base and slot arbitration

  shm_age u_age (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_ns      (i_time_ns),
      .i_hdr_accept   (hdr_accept),
      .i_window_ms    (bank_cfg[active_bank].window_ms),
      .i_scan_interval(bank_cfg[active_bank].scan_interval),
      .i_mode_armed   (mode_armed),
      .i_sw_pending   (sw_pending),
      .i_sw_op        (sw_cmd.op),
      .i_evt_count    (evt_count),
      .o_init_done    (init_done),
      .o_inject       (inject),
      .o_ctx          (age_ctx),
      .o_sw_take      (sw_take),
      .o_ms_tick      (ms_tick),
      .o_window_end   (window_end),
      .o_ms           (ms_now),
      .o_epoch        (epoch_now),
      .o_scan_wait    (scan_wait),
      .o_time_step    (time_step),
      .o_overdue      (overdue)
  );

  // registers
  shm_cfg u_cfg (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s_axi_cfg_awvalid(i_s_axi_cfg_awvalid),
      .o_s_axi_cfg_awready(axi_awready),
      .i_s_axi_cfg_awaddr (i_s_axi_cfg_awaddr),
      .i_s_axi_cfg_awprot (i_s_axi_cfg_awprot),
      .i_s_axi_cfg_wvalid (i_s_axi_cfg_wvalid),
      .o_s_axi_cfg_wready (axi_wready),
      .i_s_axi_cfg_wdata  (i_s_axi_cfg_wdata),
      .i_s_axi_cfg_wstrb  (i_s_axi_cfg_wstrb),
      .o_s_axi_cfg_bvalid (axi_bvalid),
      .i_s_axi_cfg_bready (i_s_axi_cfg_bready),
      .o_s_axi_cfg_bresp  (o_s_axi_cfg_bresp),
      .i_s_axi_cfg_arvalid(i_s_axi_cfg_arvalid),
      .o_s_axi_cfg_arready(axi_arready),
      .i_s_axi_cfg_araddr (i_s_axi_cfg_araddr),
      .i_s_axi_cfg_arprot (i_s_axi_cfg_arprot),
      .o_s_axi_cfg_rvalid (axi_rvalid),
      .i_s_axi_cfg_rready (i_s_axi_cfg_rready),
      .o_s_axi_cfg_rdata  (o_s_axi_cfg_rdata),
      .o_s_axi_cfg_rresp  (o_s_axi_cfg_rresp),
      .o_bank_cfg         (bank_cfg),
      .o_bank             (active_bank),
      .i_bank_inflight    (bank_inflight),
      .i_ms_tick          (ms_tick),
      .o_mode_armed       (mode_armed),
      .i_window_end       (window_end),
      .o_wsalt            (wsalt),
      .o_wsalt_sel        (wsalt_sel),
      .o_bsalt            (bsalt),
      .o_bsalt_gen        (bsalt_gen),
      .o_sw_pending       (sw_pending),
      .o_sw_cmd           (sw_cmd),
      .i_sw_take          (sw_take),
      .i_sw_done          (sw_done),
      .i_sw_resp          (sw_resp),
      .i_init_done        (init_done),
      .i_hdr_accept       (hdr_accept),
      .i_verdict_valid    (stage[10].valid && (stage[10].ctx.kind == ITEM_HDR)),
      .i_verdict_action   (verdict_s10.action),
      .i_rec              (s9_rec),
      .i_rec_valid        (s9_rec_valid),
      .i_evt_lost         (evt_lost),
      .i_scan_wait        (scan_wait),
      .i_time_step        (time_step),
      .i_overdue          (overdue),
      .i_bl_occupancy     (bl_occupancy),
      .i_bl_hdr_store     (bl_hdr_store),
      .i_bl_sw_store      (bl_sw_store),
      .i_s8_insert_req    (s8_insert_req),
      .i_ms               (ms_now),
      .i_epoch            (epoch_now)
  );

  assign o_s_axi_cfg_awready = i_rst_n && axi_awready;
  assign o_s_axi_cfg_wready  = i_rst_n && axi_wready;
  assign o_s_axi_cfg_bvalid  = i_rst_n && axi_bvalid;
  assign o_s_axi_cfg_arready = i_rst_n && axi_arready;
  assign o_s_axi_cfg_rvalid  = i_rst_n && axi_rvalid;

`ifndef SYNTHESIS
  shm_verdict_check #(
      .SEQ_W  (SEQ_W),
      .LATENCY(VERDICT_LATENCY)
  ) u_verdict_check (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_accept               (hdr_accept),
      .i_accept_seq           (seq_r),
      .i_m_axis_verdict_tvalid(o_m_axis_verdict_tvalid),
      .i_m_axis_verdict_tready(i_m_axis_verdict_tready),
      .i_verdict_seq          (o_m_axis_verdict_tdata[VERDICT_W-1-:SEQ_W])
  );

  listed_skips_sketch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage[4].valid && (stage[4].ctx.kind == ITEM_HDR) && s4_listed && !bl_delete_inflight
    |-> !stage_in[5].sk_read);

  one_item_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hdr_accept && inject));

  quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_s_axis_desc_tready && !o_m_axis_verdict_tvalid && !o_m_axis_event_tvalid);
`endif

endmodule
