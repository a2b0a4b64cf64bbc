module shm_vol_top
  import shm_vol_pkg::*;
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
  localparam int SW_LAST = 9;

  // unit connections
  cfg_bank_t    [    CFG_BANKS-1:0]             bank_cfg;
  logic                                         active_bank;
  logic         [    CFG_BANKS-1:0]             bank_inflight;
  logic                                         mode_armed;
  logic         [       WSALTS-1:0][SALT_W-1:0] wsalt;
  logic                                         wsalt_sel;
  logic         [       SALT_W-1:0]             psalt;
  logic         [  PSALT_GEN_W-1:0]             psalt_gen;
  logic                                         sw_pending;
  sw_cmd_t                                      sw_cmd;
  logic                                         sw_take;

  logic                                         init_done;
  logic                                         inject;
  item_ctx_t                                    age_ctx;
  logic                                         ms_tick;
  logic                                         window_end;
  logic         [      MS_BITS-1:0]             ms_now;
  logic         [   EPOCH_BITS-1:0]             epoch_now;
  logic                                         scan_wait;
  logic                                         time_step;
  logic                                         overdue;

  logic         [        KEY_W-1:0]             key_out;
  logic         [       INCR_W-1:0]             incr_out;
  logic         [        LEN_W-1:0]             len_out;
  hash_t                                        hash_out;
  costs_t                                       s8_costs;

  logic                                         s4_listed;
  logic                                         s8_listed;
  pol_outcome_e                                 s8_outcome;
  logic                                         s8_exceed;
  logic         [    PROFILE_W-1:0]             s8_profile;
  logic                                         s8_cross;
  logic         [      COUNT_W-1:0]             s9_estimate;
  record_t      [RECS_PER_ITEM-1:0]             s9_rec;
  logic         [RECS_PER_ITEM-1:0]             s9_rec_valid;
  logic                                         pol_sw_done;
  pol_resp_t                                    pol_sw_resp;
  logic                                         cms_sw_done;
  cms_resp_t                                    cms_sw_resp;
  logic         [    POL_OCC_W-1:0]             pol_occupancy;
  logic                                         pol_store;
  logic                                         pol_refuse;
  logic                                         pol_bucket_write;
  logic                                         pol_write;
  logic                                         cms_write;

  logic         [  EVT_COUNT_W-1:0]             evt_count;
  logic         [   EVT_LOST_W-1:0]             evt_lost;
  logic                                         event_tvalid;
  logic                                         axi_awready;
  logic                                         axi_wready;
  logic                                         axi_bvalid;
  logic                                         axi_arready;
  logic                                         axi_rvalid;

  // pipeline registers
  // one register per stage, kept apart so that synthesis sees flops and not a memory
  logic         [      PIPE_LAST:1]             valid_r;
  item_t                                        s0_item;
  item_t                                        stage            [1:PIPE_LAST];
  item_t                                        stage_in         [1:PIPE_LAST];
  desc_t                                        desc_r;

  // header outcome carried from S8 to the verdict
  typedef struct packed {
    pol_outcome_e         outcome;
    logic                 exceed;
    logic [PROFILE_W-1:0] profile;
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
  logic                      sw_pol_inflight;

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
    s0_item.ctx.psalt_gen = psalt_gen;
    s0_item.ctx.seq       = hdr_accept ? seq_r : '0;
  end

  always_ff @(posedge i_clk) begin
    if (hdr_accept) begin
      desc_r <= desc_t'(i_s_axis_desc_tdata);
    end
  end

  // s1 key
  shm_vol_key u_key (
      .i_desc     (desc_r),
      .i_direction(bank_cfg[stage[1].ctx.bank].direction),
      .i_metric   (bank_cfg[stage[1].ctx.bank].metric),
      .i_v4_len   (bank_cfg[stage[1].ctx.bank].v4_len),
      .i_v6_len   (bank_cfg[stage[1].ctx.bank].v6_len),
      .o_key      (key_out),
      .o_incr     (incr_out),
      .o_len      (len_out)
  );

  // s2 hashes
  shm_vol_hash u_hash (
      .i_key  (stage[2].key),
      .i_wsalt(wsalt[stage[2].ctx.wsalt_sel]),
      .i_psalt(psalt),
      .o_hash (hash_out)
  );

  // s6 to s8 bucket figures of every profile
  // the figures serve headers only, and the stages hold for every other item
  logic [7:6] cost_stage_valid;

  always_comb begin
    for (int k = 6; k <= 7; k++) begin
      cost_stage_valid[k] = stage[k].valid && (stage[k].ctx.kind == ITEM_HDR);
    end
  end

  shm_vol_cost u_cost (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stage_valid(cost_stage_valid),
      .i_s6_len     (stage[6].len),
      .i_s6_profiles(bank_cfg[stage[6].ctx.bank].profile),
      .i_s7_now     (stage[7].ctx.now),
      .i_s7_profiles(bank_cfg[stage[7].ctx.bank].profile),
      .o_s8_cost    (s8_costs)
  );

  // software policer change in flight
  function automatic logic pol_change_op(sw_op_e op);
    return (op == OP_POL_INSERT) || (op == OP_POL_DELETE);
  endfunction

  always_comb begin
    sw_pol_inflight = s0_item.valid && (s0_item.ctx.kind == ITEM_SW) && pol_change_op(sw_cmd.op);
    for (int k = 1; k <= SW_LAST; k++) begin
      if (stage[k].valid && (stage[k].ctx.kind == ITEM_SW) && pol_change_op(sw_cmd.op)) begin
        sw_pol_inflight = 1'b1;
      end
    end
  end

  // stage inputs
  always_comb begin
    stage_in[1] = s0_item;
    for (int k = 2; k <= PIPE_LAST; k++) begin
      stage_in[k] = stage[k-1];
    end

    case (stage[1].ctx.kind)
      ITEM_HDR: begin
        stage_in[2].key  = key_out;
        stage_in[2].incr = incr_out;
        stage_in[2].len  = len_out;
      end
      ITEM_SW: stage_in[2].key = sw_cmd.key;
      default: ;
    endcase

    if ((stage[2].ctx.kind == ITEM_HDR) || (stage[2].ctx.kind == ITEM_SW)) begin
      stage_in[3].hash = hash_out;
    end else begin
      for (int r = 0; r < CMS_ROWS; r++) begin
        stage_in[3].hash.row_index[r] = stage[2].ctx.maint_index;
      end
      stage_in[3].hash.pol_set = stage[2].ctx.maint_set;
    end

    case (stage[4].ctx.kind)
      ITEM_HDR:  stage_in[5].cms_read = !(s4_listed && !sw_pol_inflight);
      ITEM_SW:   stage_in[5].cms_read = (sw_cmd.op == OP_CMS_READ);
      ITEM_SCAN: stage_in[5].cms_read = 1'b1;
      default:   stage_in[5].cms_read = 1'b0;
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
  for (genvar k = 1; k <= PIPE_LAST; k++) begin : g_stage
    item_t data_r;

    always_ff @(posedge i_clk) begin
      if (stage_in[k].valid) begin
        data_r <= stage_in[k];
      end
    end

    always_comb begin
      stage[k]       = data_r;
      stage[k].valid = valid_r[k];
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
  shm_vol_pol u_pol (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s3               (stage[3]),
      .i_s4               (stage[4]),
      .i_s5               (stage[5]),
      .i_s6               (stage[6]),
      .i_s7               (stage[7]),
      .i_s8               (stage[8]),
      .i_s8_costs         (s8_costs),
      .i_s8_hold_ms       (bank_cfg[stage[8].ctx.bank].hold_ms),
      .i_s8_detect_profile(bank_cfg[stage[8].ctx.bank].detect_profile),
      .i_sw_cmd           (sw_cmd),
      .i_psalt_gen        (psalt_gen),
      .i_s8_cross         (s8_cross),
      .i_s9_estimate      (s9_estimate),
      .o_s4_listed        (s4_listed),
      .o_s8_listed        (s8_listed),
      .o_s8_outcome       (s8_outcome),
      .o_s8_exceed        (s8_exceed),
      .o_s8_profile       (s8_profile),
      .o_s9_rec           (s9_rec),
      .o_s9_rec_valid     (s9_rec_valid),
      .o_s9_sw_done       (pol_sw_done),
      .o_s9_sw_resp       (pol_sw_resp),
      .o_occupancy        (pol_occupancy),
      .o_s8_store         (pol_store),
      .o_s9_refuse        (pol_refuse),
      .o_s9_bucket_write  (pol_bucket_write),
      .o_s9_write         (pol_write)
  );

  shm_vol_cms u_cms (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s4          (stage[4]),
      .i_s5          (stage[5]),
      .i_s6          (stage[6]),
      .i_s7          (stage[7]),
      .i_s8          (stage[8]),
      .i_s7_threshold(bank_cfg[stage[7].ctx.bank].threshold),
      .i_s8_listed   (s8_listed),
      .i_sw_cmd      (sw_cmd),
      .o_s8_cross    (s8_cross),
      .o_s9_estimate (s9_estimate),
      .o_s9_sw_done  (cms_sw_done),
      .o_s9_sw_resp  (cms_sw_resp),
      .o_s9_write    (cms_write)
  );

  // outcome to verdict
  always_ff @(posedge i_clk) begin
    if (stage[8].valid) begin
      outcome_s9_r.outcome <= s8_outcome;
      outcome_s9_r.exceed  <= s8_exceed;
      outcome_s9_r.profile <= s8_profile;
    end
    if (stage[9].valid) begin
      outcome_s10_r <= outcome_s9_r;
    end
  end

  // s10 verdict encode
  always_comb begin
    action_e profile_action;
    profile_action = bank_cfg[stage[10].ctx.bank].profile[
        outcome_s10_r.profile[PROFILE_SEL_W-1:0]].action;

    verdict_s10.seq = stage[10].ctx.seq;
    verdict_s10.action = ACT_PASS;
    verdict_s10.reason = RSN_NOT_LISTED;
    case (outcome_s10_r.outcome)
      POL_CONFORM: verdict_s10.reason = RSN_CONFORM;
      POL_EXCEED: begin
        verdict_s10.action = profile_action;
        verdict_s10.reason = RSN_EXCEED;
      end
      POL_DETECTED: begin
        verdict_s10.action = outcome_s10_r.exceed ? profile_action : ACT_PASS;
        verdict_s10.reason = RSN_DETECTED;
      end
      POL_REFUSED: verdict_s10.reason = RSN_REFUSED;
      default: ;
    endcase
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
  shm_vol_age u_age (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_ns      (i_time_ns),
      .i_hdr_accept   (hdr_accept),
      .i_window_ms    (bank_cfg[active_bank].window_ms),
      .i_scan_interval(bank_cfg[active_bank].scan_interval),
      .i_mode_armed   (mode_armed),
      .i_sw_pending   (sw_pending),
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
  shm_vol_cfg u_cfg (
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
      .o_psalt            (psalt),
      .o_psalt_gen        (psalt_gen),
      .o_sw_pending       (sw_pending),
      .o_sw_cmd           (sw_cmd),
      .i_sw_take          (sw_take),
      .i_pol_sw_done      (pol_sw_done),
      .i_pol_sw_resp      (pol_sw_resp),
      .i_cms_sw_done      (cms_sw_done),
      .i_cms_sw_resp      (cms_sw_resp),
      .i_init_done        (init_done),
      .i_hdr_accept       (hdr_accept),
      .i_verdict_valid    (stage[10].valid && (stage[10].ctx.kind == ITEM_HDR)),
      .i_verdict_reason   (verdict_s10.reason),
      .i_verdict_action   (verdict_s10.action),
      .i_rec              (s9_rec),
      .i_rec_valid        (s9_rec_valid),
      .i_refuse           (pol_refuse),
      .i_evt_lost         (evt_lost),
      .i_scan_wait        (scan_wait),
      .i_time_step        (time_step),
      .i_overdue          (overdue),
      .i_occupancy        (pol_occupancy),
      .i_pol_store        (pol_store),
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

  one_item_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hdr_accept && inject));

  quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_s_axis_desc_tready && !o_m_axis_verdict_tvalid && !o_m_axis_event_tvalid);

  // low power
  listed_skips_sketch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage[4].valid && (stage[4].ctx.kind == ITEM_HDR) && s4_listed && !sw_pol_inflight
    |-> !stage_in[5].cms_read);

  listed_writes_no_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage[8].valid && (stage[8].ctx.kind == ITEM_HDR) && s8_listed |=> !cms_write);

  exceed_writes_no_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage[8].valid && (stage[8].ctx.kind == ITEM_HDR) && (s8_outcome == POL_EXCEED)
    |=> !pol_bucket_write);

  // with no item in flight the tables are left alone
  idle_tables_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !stage[8].valid |=> !cms_write && !pol_write);
`endif

endmodule
