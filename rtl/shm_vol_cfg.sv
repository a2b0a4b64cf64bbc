module shm_vol_cfg
  import shm_vol_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // register port
    input  logic                                      i_s_axi_cfg_awvalid,
    output logic                                      o_s_axi_cfg_awready,
    input  logic      [   CFG_ADDR_W-1:0]             i_s_axi_cfg_awaddr,
    input  logic      [   AXI_PROT_W-1:0]             i_s_axi_cfg_awprot,
    input  logic                                      i_s_axi_cfg_wvalid,
    output logic                                      o_s_axi_cfg_wready,
    input  logic      [   CFG_DATA_W-1:0]             i_s_axi_cfg_wdata,
    input  logic      [   CFG_STRB_W-1:0]             i_s_axi_cfg_wstrb,
    output logic                                      o_s_axi_cfg_bvalid,
    input  logic                                      i_s_axi_cfg_bready,
    output logic      [   AXI_RESP_W-1:0]             o_s_axi_cfg_bresp,
    input  logic                                      i_s_axi_cfg_arvalid,
    output logic                                      o_s_axi_cfg_arready,
    input  logic      [   CFG_ADDR_W-1:0]             i_s_axi_cfg_araddr,
    input  logic      [   AXI_PROT_W-1:0]             i_s_axi_cfg_arprot,
    output logic                                      o_s_axi_cfg_rvalid,
    input  logic                                      i_s_axi_cfg_rready,
    output logic      [   CFG_DATA_W-1:0]             o_s_axi_cfg_rdata,
    output logic      [   AXI_RESP_W-1:0]             o_s_axi_cfg_rresp,
    // banks and salts
    output cfg_bank_t [    CFG_BANKS-1:0]             o_bank_cfg,
    output logic                                      o_bank,
    input  logic      [    CFG_BANKS-1:0]             i_bank_inflight,
    input  logic                                      i_ms_tick,
    output logic                                      o_mode_armed,
    input  logic                                      i_window_end,
    output logic      [       WSALTS-1:0][SALT_W-1:0] o_wsalt,
    output logic                                      o_wsalt_sel,
    output logic      [       SALT_W-1:0]             o_psalt,
    output logic      [  PSALT_GEN_W-1:0]             o_psalt_gen,
    // software table access
    output logic                                      o_sw_pending,
    output sw_cmd_t                                   o_sw_cmd,
    input  logic                                      i_sw_take,
    input  logic                                      i_pol_sw_done,
    input  pol_resp_t                                 i_pol_sw_resp,
    input  logic                                      i_cms_sw_done,
    input  cms_resp_t                                 i_cms_sw_resp,
    // counters and status
    input  logic                                      i_init_done,
    input  logic                                      i_hdr_accept,
    input  logic                                      i_verdict_valid,
    input  reason_e                                   i_verdict_reason,
    input  action_e                                   i_verdict_action,
    /* verilator lint_off UNUSEDSIGNAL */  // only the record kind is counted here
    input  record_t   [RECS_PER_ITEM-1:0]             i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [RECS_PER_ITEM-1:0]             i_rec_valid,
    input  logic                                      i_refuse,
    input  logic      [   EVT_LOST_W-1:0]             i_evt_lost,
    input  logic                                      i_scan_wait,
    input  logic                                      i_time_step,
    input  logic                                      i_overdue,
    input  logic      [    POL_OCC_W-1:0]             i_occupancy,
    input  logic                                      i_pol_store,
    input  logic      [      MS_BITS-1:0]             i_ms,
    input  logic      [   EPOCH_BITS-1:0]             i_epoch
);

  localparam int DATA_W = CFG_DATA_W;
  localparam int ADD_W = $clog2(RECS_PER_ITEM + 1);
  localparam int OP_KEY_WORDS = 3;

  // counters
  localparam int COUNTERS = 9;
  localparam int CNT_HEADERS = 0;
  localparam int CNT_CONFORM = 1;
  localparam int CNT_EXCEED = 2;
  localparam int CNT_INSERT = 3;
  localparam int CNT_RELEASE = 4;
  localparam int CNT_REFUSE = 5;
  localparam int CNT_EVT_LOSS = 6;
  localparam int CNT_SCAN_WAIT = 7;
  localparam int CNT_TIME_STEP = 8;

  // reset settings
  localparam profile_t PROFILE_RESET = '{
      action: ACT_DROP,
      rate_exp: RATE_EXP_W'(9),
      rate_mant: RATE_MANT_W'(2048),
      tolerance_ns: TOLERANCE_W'(1_000_000)
  };

  localparam cfg_bank_t BANK_RESET = '{
      direction: 1'b0,
      metric: 1'b0,
      v4_len: V4_LEN_W'(V4_LEN_MAX),
      v6_len: V6_LEN_W'(V6_LEN_MAX),
      window_ms: WINDOW_MS_BITS'(100),
      threshold: THRESHOLD_BITS'(THRESHOLD_RESET),
      hold_ms: HOLD_MS_BITS'(10000),
      scan_interval: SCAN_INTERVAL_BITS'(64),
      detect_profile: '0,
      profile: {PROFILES{PROFILE_RESET}}
  };

  // register port
  logic                                     write_req;
  logic      [  CFG_ADDR_W-1:0]             write_addr;
  logic      [      DATA_W-1:0]             wdata;
  logic      [  CFG_STRB_W-1:0]             write_strb;
  logic                                     write_error;
  logic                                     read_req;
  logic      [  CFG_ADDR_W-1:0]             read_addr;
  logic      [      DATA_W-1:0]             read_data;
  logic                                     read_error;

  // accepted writes
  logic                                     write_sticky;
  logic                                     write_ctrl;
  logic                                     write_mode;
  logic                                     write_window_ms;
  logic                                     write_threshold;
  logic                                     write_hold_ms;
  logic                                     write_scan_interval;
  logic                                     write_detect_profile;
  logic      [    PROFILES-1:0]             write_rate;
  logic      [    PROFILES-1:0]             write_tolerance;
  logic      [    PROFILES-1:0]             write_action;
  logic                                     write_wsalt_lo;
  logic                                     write_wsalt_hi;
  logic                                     write_psalt_lo;
  logic                                     write_psalt_hi;
  logic      [OP_KEY_WORDS-1:0]             write_op_key;
  logic                                     write_op_arg;
  logic                                     write_op_cmd;
  logic                                     shadow_write;

  // configuration
  cfg_bank_t                                shadow_r;
  cfg_bank_t                                shadow_nxt;
  /* verilator lint_off UNUSEDSIGNAL */  // only the mode fields of the stage are compared
  cfg_bank_t                                staging;
  /* verilator lint_on UNUSEDSIGNAL */
  cfg_bank_t [   CFG_BANKS-1:0]             bank_cfg;
  cfg_bank_t                                active;
  logic                                     bank;
  logic                                     commit_pending;
  logic                                     commit_ready;
  logic                                     commit_write;
  logic                                     commit_mode_change;
  logic                                     commit_apply;

  // salts
  logic      [      DATA_W-1:0]             wsalt_lo_r;
  logic      [      DATA_W-1:0]             wsalt_hi_r;
  /* verilator lint_off UNUSEDSIGNAL */  // a salt stage needs no compare, and its apply strobe no logic
  logic      [      SALT_W-1:0]             wsalt_staged;
  logic                                     wsalt_apply;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      WSALTS-1:0][SALT_W-1:0] wsalt;
  logic                                     wsalt_sel;
  logic                                     wsalt_pending;
  logic                                     wsalt_write;
  logic      [      DATA_W-1:0]             psalt_lo_r;
  logic      [      DATA_W-1:0]             psalt_hi_r;
  logic      [ PSALT_GEN_W-1:0]             psalt_gen_r;
  logic                                     psalt_write;

  // software ops
  logic      [       KEY_W-1:0]             op_key_r;
  logic      [      DATA_W-1:0]             op_arg_r;
  sw_cmd_t                                  sw_cmd_r;
  logic                                     op_done_any;
  logic                                     op_busy_r;
  logic                                     op_busy_nxt;
  logic                                     op_pending_r;
  logic                                     op_pending_nxt;
  logic                                     op_done_r;
  logic                                     op_done_nxt;
  pol_resp_t                                pol_res_r;
  cms_resp_t                                cms_res_r;

  // counters and flags
  logic                                     verdict_conform;
  logic                                     verdict_exceed;
  logic      [    COUNTERS-1:0][DATA_W-1:0] counter_r;
  logic      [    COUNTERS-1:0][ ADD_W-1:0] counter_add;
  logic      [    STICKY_W-1:0]             sticky_r;
  logic      [    STICKY_W-1:0]             sticky_nxt;
  logic      [    STICKY_W-1:0]             sticky_set;
  logic      [    STICKY_W-1:0]             sticky_clear;

  // register port
  shm_axil_slave #(
      .ADDR_W(CFG_ADDR_W),
      .DATA_W(CFG_DATA_W)
  ) u_slave (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_s_axi_awvalid(i_s_axi_cfg_awvalid),
      .o_s_axi_awready(o_s_axi_cfg_awready),
      .i_s_axi_awaddr (i_s_axi_cfg_awaddr),
      .i_s_axi_awprot (i_s_axi_cfg_awprot),
      .i_s_axi_wvalid (i_s_axi_cfg_wvalid),
      .o_s_axi_wready (o_s_axi_cfg_wready),
      .i_s_axi_wdata  (i_s_axi_cfg_wdata),
      .i_s_axi_wstrb  (i_s_axi_cfg_wstrb),
      .o_s_axi_bvalid (o_s_axi_cfg_bvalid),
      .i_s_axi_bready (i_s_axi_cfg_bready),
      .o_s_axi_bresp  (o_s_axi_cfg_bresp),
      .i_s_axi_arvalid(i_s_axi_cfg_arvalid),
      .o_s_axi_arready(o_s_axi_cfg_arready),
      .i_s_axi_araddr (i_s_axi_cfg_araddr),
      .i_s_axi_arprot (i_s_axi_cfg_arprot),
      .o_s_axi_rvalid (o_s_axi_cfg_rvalid),
      .i_s_axi_rready (i_s_axi_cfg_rready),
      .o_s_axi_rdata  (o_s_axi_cfg_rdata),
      .o_s_axi_rresp  (o_s_axi_cfg_rresp),
      .o_wr_req       (write_req),
      .o_wr_addr      (write_addr),
      .o_wr_data      (wdata),
      .o_wr_strb      (write_strb),
      .i_wr_error     (write_error),
      .o_rd_req       (read_req),
      .o_rd_addr      (read_addr),
      .i_rd_data      (read_data),
      .i_rd_error     (read_error)
  );

  // register decode
  shm_vol_cfg_regs u_regs (
      .i_write_req           (write_req),
      .i_write_addr          (write_addr),
      .i_write_data          (wdata),
      .i_write_strb          (write_strb),
      .o_write_error         (write_error),
      .o_write_sticky        (write_sticky),
      .o_write_ctrl          (write_ctrl),
      .o_write_mode          (write_mode),
      .o_write_window_ms     (write_window_ms),
      .o_write_threshold     (write_threshold),
      .o_write_hold_ms       (write_hold_ms),
      .o_write_scan_interval (write_scan_interval),
      .o_write_detect_profile(write_detect_profile),
      .o_write_rate          (write_rate),
      .o_write_tolerance     (write_tolerance),
      .o_write_action        (write_action),
      .o_write_wsalt_lo      (write_wsalt_lo),
      .o_write_wsalt_hi      (write_wsalt_hi),
      .o_write_psalt_lo      (write_psalt_lo),
      .o_write_psalt_hi      (write_psalt_hi),
      .o_write_op_key        (write_op_key),
      .o_write_op_arg        (write_op_arg),
      .o_write_op_cmd        (write_op_cmd),
      .i_read_addr           (read_addr),
      .o_read_data           (read_data),
      .o_read_error          (read_error),
      .i_init_done           (i_init_done),
      .i_commit_pending      (commit_pending),
      .i_wsalt_pending       (wsalt_pending),
      .i_op_busy             (op_busy_r),
      .i_op_done             (op_done_r),
      .i_bank                (bank),
      .i_sticky              (sticky_r),
      .i_shadow              (shadow_r),
      .i_active              (active),
      .i_wsalt               ({wsalt_hi_r, wsalt_lo_r}),
      .i_psalt               ({psalt_hi_r, psalt_lo_r}),
      .i_psalt_gen           (psalt_gen_r),
      .i_op_key              (op_key_r),
      .i_op_arg              (op_arg_r),
      .i_op_cmd              (sw_cmd_r),
      .i_pol_res             (pol_res_r),
      .i_cms_res             (cms_res_r),
      .i_cnt_headers         (counter_r[CNT_HEADERS]),
      .i_cnt_conform         (counter_r[CNT_CONFORM]),
      .i_cnt_exceed          (counter_r[CNT_EXCEED]),
      .i_cnt_insert          (counter_r[CNT_INSERT]),
      .i_cnt_release         (counter_r[CNT_RELEASE]),
      .i_cnt_refuse          (counter_r[CNT_REFUSE]),
      .i_cnt_evt_loss        (counter_r[CNT_EVT_LOSS]),
      .i_cnt_scan_wait       (counter_r[CNT_SCAN_WAIT]),
      .i_cnt_time_step       (counter_r[CNT_TIME_STEP]),
      .i_occupancy           (i_occupancy),
      .i_pol_store           (i_pol_store),
      .i_ms                  (i_ms),
      .i_epoch               (i_epoch)
  );

  // shadow registers
  always_comb begin
    shadow_nxt = shadow_r;

    if (write_mode) begin
      shadow_nxt.direction = wdata[0];
      shadow_nxt.metric = wdata[1];
      shadow_nxt.v4_len = wdata[8+:V4_LEN_W];
      shadow_nxt.v6_len = wdata[16+:V6_LEN_W];
    end
    if (write_window_ms) begin
      shadow_nxt.window_ms = wdata[WINDOW_MS_BITS-1:0];
    end
    if (write_threshold) begin
      shadow_nxt.threshold = wdata[THRESHOLD_BITS-1:0];
    end
    if (write_hold_ms) begin
      shadow_nxt.hold_ms = wdata[HOLD_MS_BITS-1:0];
    end
    if (write_scan_interval) begin
      shadow_nxt.scan_interval = wdata[SCAN_INTERVAL_BITS-1:0];
    end
    if (write_detect_profile) begin
      shadow_nxt.detect_profile = wdata[PROFILE_W-1:0];
    end

    for (int p = 0; p < PROFILES; p++) begin
      if (write_rate[p]) begin
        shadow_nxt.profile[p].rate_mant = wdata[RATE_MANT_W-1:0];
        shadow_nxt.profile[p].rate_exp  = wdata[16+:RATE_EXP_W];
      end
      if (write_tolerance[p]) begin
        shadow_nxt.profile[p].tolerance_ns = wdata[TOLERANCE_W-1:0];
      end
      if (write_action[p]) begin
        shadow_nxt.profile[p].action = action_e'(wdata[1:0]);
      end
    end
  end

  assign shadow_write = write_mode || write_window_ms || write_threshold || write_hold_ms ||
      write_scan_interval || write_detect_profile || (|write_rate) || (|write_tolerance) ||
      (|write_action);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= BANK_RESET;
    end else if (shadow_write) begin
      shadow_r <= shadow_nxt;
    end
  end

  // commit
  assign commit_write = write_ctrl && wdata[0];
  assign commit_mode_change = (staging.direction != active.direction) ||
      (staging.metric != active.metric) || (staging.v4_len != active.v4_len) ||
      (staging.v6_len != active.v6_len);

  // a key or metric change must also wait for a tick, so the new window starts on it
  assign commit_ready = !i_bank_inflight[!bank] && (!commit_mode_change || i_ms_tick);

  shm_bank_commit #(
      .WIDTH($bits(cfg_bank_t)),
      .RESET(BANK_RESET)
  ) u_commit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stage     (commit_write),
      .i_stage_data(shadow_r),
      .i_apply_ok  (commit_ready),
      .o_pending   (commit_pending),
      .o_apply     (commit_apply),
      .o_staged    (staging),
      .o_sel       (bank),
      .o_bank      (bank_cfg)
  );

  assign active = bank_cfg[bank];
  assign o_bank_cfg = bank_cfg;
  assign o_bank = bank;

  // the age unit ends the window where this flag meets its own tick, which keeps the tick from
  // passing through this unit and back within a cycle. the flag is the apply condition less the tick
  assign o_mode_armed = commit_pending && commit_mode_change && !i_bank_inflight[!bank];

  // window salt
  assign wsalt_write = write_ctrl && wdata[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsalt_lo_r <= '0;
      wsalt_hi_r <= '0;
    end else begin
      if (write_wsalt_lo) begin
        wsalt_lo_r <= wdata;
      end
      if (write_wsalt_hi) begin
        wsalt_hi_r <= wdata;
      end
    end
  end

  shm_bank_commit #(
      .WIDTH(SALT_W)
  ) u_wsalt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stage     (wsalt_write),
      .i_stage_data({wsalt_hi_r, wsalt_lo_r}),
      .i_apply_ok  (i_window_end),
      .o_pending   (wsalt_pending),
      .o_apply     (wsalt_apply),
      .o_staged    (wsalt_staged),
      .o_sel       (wsalt_sel),
      .o_bank      (wsalt)
  );

  assign o_wsalt = wsalt;
  assign o_wsalt_sel = wsalt_sel;

  // policer salt
  assign psalt_write = write_psalt_lo || write_psalt_hi;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      psalt_lo_r  <= '0;
      psalt_hi_r  <= '0;
      psalt_gen_r <= '0;
    end else if (psalt_write) begin
      if (write_psalt_lo) begin
        psalt_lo_r <= wdata;
      end
      if (write_psalt_hi) begin
        psalt_hi_r <= wdata;
      end
      psalt_gen_r <= psalt_gen_r + PSALT_GEN_W'(1);
    end
  end

  assign o_psalt = {psalt_hi_r, psalt_lo_r};
  assign o_psalt_gen = psalt_gen_r;

  // op operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_key_r <= '0;
      op_arg_r <= '0;
    end else begin
      if (write_op_key[0]) begin
        op_key_r[0*DATA_W+:DATA_W] <= wdata;
      end
      if (write_op_key[1]) begin
        op_key_r[1*DATA_W+:DATA_W] <= wdata;
      end
      if (write_op_key[2]) begin
        op_key_r[KEY_W-1:2*DATA_W] <= wdata[KEY_W-2*DATA_W-1:0];
      end
      if (write_op_arg) begin
        op_arg_r <= wdata;
      end
    end
  end

  // op command and handshake
  assign op_done_any = i_pol_sw_done || i_cms_sw_done;
  assign op_busy_nxt = (op_busy_r && !op_done_any) || write_op_cmd;
  assign op_pending_nxt = (op_pending_r && !i_sw_take) || write_op_cmd;
  assign op_done_nxt = !write_op_cmd && (op_done_r || op_done_any);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_busy_r <= 1'b0;
      op_pending_r <= 1'b0;
      op_done_r <= 1'b0;
    end else begin
      op_busy_r <= op_busy_nxt;
      op_pending_r <= op_pending_nxt;
      op_done_r <= op_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sw_cmd_r <= '0;
    end else if (write_op_cmd) begin
      sw_cmd_r.op <= sw_op_e'(wdata[2:0]);
      sw_cmd_r.key <= op_key_r;
      sw_cmd_r.hold_ms <= HOLD_MS_BITS'(op_arg_r);
      sw_cmd_r.profile <= wdata[4+:PROFILE_W];
      sw_cmd_r.is_static <= wdata[8];
    end
  end

  // every result field is replaced at completion, so the other table's fields read as zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pol_res_r <= '0;
      cms_res_r <= '0;
    end else if (op_done_any) begin
      pol_res_r <= i_pol_sw_done ? i_pol_sw_resp : '0;
      cms_res_r <= i_cms_sw_done ? i_cms_sw_resp : '0;
    end
  end

  assign o_sw_pending = op_pending_r;
  assign o_sw_cmd = sw_cmd_r;

  // counter increments
  assign verdict_conform = (i_verdict_action == ACT_PASS) &&
      ((i_verdict_reason == RSN_CONFORM) || (i_verdict_reason == RSN_DETECTED));
  assign verdict_exceed = (i_verdict_reason == RSN_EXCEED) ||
      ((i_verdict_reason == RSN_DETECTED) && (i_verdict_action != ACT_PASS));

  always_comb begin
    counter_add = '0;
    counter_add[CNT_HEADERS] = ADD_W'(i_hdr_accept);
    counter_add[CNT_CONFORM] = ADD_W'(i_verdict_valid && verdict_conform);
    counter_add[CNT_EXCEED] = ADD_W'(i_verdict_valid && verdict_exceed);
    counter_add[CNT_REFUSE] = ADD_W'(i_refuse);
    counter_add[CNT_EVT_LOSS] = ADD_W'(i_evt_lost);
    counter_add[CNT_SCAN_WAIT] = ADD_W'(i_scan_wait);
    counter_add[CNT_TIME_STEP] = ADD_W'(i_time_step);

    for (int k = 0; k < RECS_PER_ITEM; k++) begin
      if (i_rec_valid[k] && (i_rec[k].kind == REC_INSERT)) begin
        counter_add[CNT_INSERT] = counter_add[CNT_INSERT] + ADD_W'(1);
      end
      if (i_rec_valid[k] && (i_rec[k].kind == REC_RELEASE)) begin
        counter_add[CNT_RELEASE] = counter_add[CNT_RELEASE] + ADD_W'(1);
      end
    end
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counter_r[c] <= '0;
      end else if (counter_add[c] != '0) begin
        counter_r[c] <= counter_r[c] + DATA_W'(counter_add[c]);
      end
    end
  end

  // sticky flags
  assign sticky_set[STICKY_EVT_LOST] = (i_evt_lost != '0);
  assign sticky_set[STICKY_OVERDUE] = i_overdue;
  assign sticky_set[STICKY_TIME_STEP] = i_time_step;
  assign sticky_clear = write_sticky ? wdata[STICKY_W-1:0] : '0;
  assign sticky_nxt = sticky_set | (sticky_r & ~sticky_clear);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else begin
      sticky_r <= sticky_nxt;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // register port
  a_read_known :
  assert property (read_req |-> !$isunknown({read_error, read_data}));
  a_write_known :
  assert property (write_req |-> !$isunknown(write_error));

  // banks
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_bank_checks
    a_active_bank_fixed :
    assert property (o_bank == 1'(b) |=> $stable(o_bank_cfg[b]));
    a_inflight_bank_fixed :
    assert property (i_bank_inflight[b] |=> $stable(o_bank_cfg[b]));
  end
  a_no_flip_in_flight :
  assert property (i_bank_inflight[!o_bank] |=> $stable(o_bank));
  a_flip_with_armed_tick :
  assert property ((commit_apply && commit_mode_change) == (o_mode_armed && i_ms_tick));
  a_flip_needs_commit :
  assert property (!commit_pending |=> $stable(o_bank));
  a_commit_write_not_pending :
  assert property (commit_write |-> !commit_pending);

  // software ops
  a_sw_cmd_stable :
  assert property (op_busy_r |=> !op_busy_r || $stable(o_sw_cmd));
  a_pending_inside_busy :
  assert property (o_sw_pending |-> op_busy_r);
  a_take_when_pending :
  assert property (i_sw_take |-> o_sw_pending);
  a_done_after_take :
  assert property (op_done_any |-> op_busy_r && !o_sw_pending);
  a_one_done :
  assert property (!(i_pol_sw_done && i_cms_sw_done));
  a_cms_done_for_cms_read :
  assert property (i_cms_sw_done |-> o_sw_cmd.op == OP_CMS_READ);
  a_pol_done_for_pol_op :
  assert property (i_pol_sw_done |-> (o_sw_cmd.op != OP_CMS_READ));
  a_sw_op_valid :
  assert property (op_busy_r |-> (o_sw_cmd.op != OP_NONE) && (o_sw_cmd.op <= OP_CMS_READ));
  a_sw_profile_valid :
  assert property (op_busy_r |-> 32'(o_sw_cmd.profile) < PROFILES);

  // salts
  a_psalt_empty_table :
  assert property (psalt_write |-> i_occupancy == '0);
  a_psalt_no_store :
  assert property (psalt_write |-> !i_pol_store);
  a_wsalt_at_window_end :
  assert property (!i_window_end |=> $stable(o_wsalt_sel) && $stable(o_wsalt));

  // settings in range
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_range_checks
    a_window_in_range :
    assert property (o_bank_cfg[b].window_ms >= WINDOW_MS_BITS'(WINDOW_MS_MIN) &&
                     o_bank_cfg[b].window_ms <= WINDOW_MS_BITS'(WINDOW_MS_MAX));
    a_scan_in_range :
    assert property (o_bank_cfg[b].scan_interval >= SCAN_INTERVAL_BITS'(SCAN_INTERVAL_MIN) &&
                     o_bank_cfg[b].scan_interval <= SCAN_INTERVAL_BITS'(SCAN_INTERVAL_MAX));
    a_threshold_nonzero :
    assert property (o_bank_cfg[b].threshold != '0);
    a_detect_profile_in_range :
    assert property (32'(o_bank_cfg[b].detect_profile) < PROFILES);
  end
`endif

endmodule
