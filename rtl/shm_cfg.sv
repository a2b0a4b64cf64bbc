module shm_cfg
  import shm_pkg::*;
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
    output logic      [       SALT_W-1:0]             o_bsalt,
    output logic      [  BSALT_GEN_W-1:0]             o_bsalt_gen,
    // software table access
    output logic                                      o_sw_pending,
    output sw_cmd_t                                   o_sw_cmd,
    input  logic                                      i_sw_take,
    input  logic                                      i_sw_done,
    input  sw_resp_t                                  i_sw_resp,
    // counters and status
    input  logic                                      i_init_done,
    input  logic                                      i_hdr_accept,
    input  logic                                      i_verdict_valid,
    input  action_e                                   i_verdict_action,
    /* verilator lint_off UNUSEDSIGNAL */  // only the record kind is counted here
    input  record_t   [RECS_PER_ITEM-1:0]             i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [RECS_PER_ITEM-1:0]             i_rec_valid,
    input  logic      [   EVT_LOST_W-1:0]             i_evt_lost,
    input  logic                                      i_scan_wait,
    input  logic                                      i_time_step,
    input  logic                                      i_overdue,
    input  logic      [     BL_OCC_W-1:0]             i_bl_occupancy,
    input  logic                                      i_bl_hdr_store,
    input  logic                                      i_bl_sw_store,
    input  logic                                      i_s8_insert_req,
    input  logic      [      MS_BITS-1:0]             i_ms,
    input  logic      [   EPOCH_BITS-1:0]             i_epoch
);

  localparam int DATA_W = CFG_DATA_W;
  localparam int ADD_W = $clog2(RECS_PER_ITEM + 1);
  localparam logic [2:0] OP_RESERVED = 3'd7;

  localparam cfg_bank_t BANK_RESET = '{
      v4_prefix24: 1'b0,
      v6_fold128: 1'b0,
      field: FIELD_ADDR,
      action: ACT_MARK,
      window_ms: WINDOW_MS_BITS'(1000),
      threshold: THRESHOLD_BITS'(THRESHOLD_RESET),
      block_ms: BLOCK_MS_BITS'(60000),
      scan_interval: SCAN_INTERVAL_BITS'(64)
  };

  // decoded write
  logic                                            write_ok;
  write_target_e                                   write_target;
  logic          [      OP_WORD_W-1:0]             write_word;
  logic          [         DATA_W-1:0]             wdata;
  cfg_view_t                                       view;

  // configuration
  cfg_bank_t                                       shadow_r;
  cfg_bank_t                                       shadow_nxt;
  /* verilator lint_off UNUSEDSIGNAL */  // only the mode fields of the stage are compared
  cfg_bank_t                                       staging;
  /* verilator lint_on UNUSEDSIGNAL */
  cfg_bank_t     [      CFG_BANKS-1:0]             bank_cfg;
  cfg_bank_t                                       active;
  logic                                            bank;
  logic                                            commit_pending;
  logic                                            commit_ready;
  logic                                            commit_write;
  logic                                            commit_mode_change;
  logic                                            commit_apply;

  // salts
  logic          [         DATA_W-1:0]             wsalt_lo_r;
  logic          [         DATA_W-1:0]             wsalt_hi_r;
  /* verilator lint_off UNUSEDSIGNAL */  // a salt stage needs no compare, and its apply strobe no logic
  logic          [         SALT_W-1:0]             wsalt_staged;
  logic                                            wsalt_apply;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [         WSALTS-1:0][SALT_W-1:0] wsalt;
  logic                                            wsalt_sel;
  logic                                            wsalt_pending;
  logic                                            wsalt_write;
  logic          [         DATA_W-1:0]             bsalt_lo_r;
  logic          [         DATA_W-1:0]             bsalt_hi_r;
  logic          [    BSALT_GEN_W-1:0]             bsalt_gen_r;
  logic                                            bsalt_write;
  logic                                            bl_store;

  // software ops
  logic          [         DATA_W-1:0]             op_key_lo_r;
  logic          [         DATA_W-1:0]             op_key_hi_r;
  logic          [         DATA_W-1:0]             op_arg_r;
  logic          [OP_BITMAP_WORDS-1:0][DATA_W-1:0] op_bitmap_r;
  sw_cmd_t                                         sw_cmd_r;
  logic                                            op_write;
  logic                                            op_busy_r;
  logic                                            op_busy_nxt;
  logic                                            op_pending_r;
  logic                                            op_pending_nxt;
  logic                                            op_done_r;
  logic                                            op_done_nxt;
  sw_resp_t                                        op_res_r;

  // counters and flags
  logic          [       COUNTERS-1:0][DATA_W-1:0] counter_r;
  logic          [       COUNTERS-1:0][ ADD_W-1:0] counter_add;
  logic          [       STICKY_W-1:0]             sticky_r;
  logic          [       STICKY_W-1:0]             sticky_nxt;
  logic          [       STICKY_W-1:0]             sticky_set;
  logic          [       STICKY_W-1:0]             sticky_clear;

  // register port and decode
  shm_cfg_bus u_bus (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_s_axi_cfg_awvalid(i_s_axi_cfg_awvalid),
      .o_s_axi_cfg_awready(o_s_axi_cfg_awready),
      .i_s_axi_cfg_awaddr (i_s_axi_cfg_awaddr),
      .i_s_axi_cfg_awprot (i_s_axi_cfg_awprot),
      .i_s_axi_cfg_wvalid (i_s_axi_cfg_wvalid),
      .o_s_axi_cfg_wready (o_s_axi_cfg_wready),
      .i_s_axi_cfg_wdata  (i_s_axi_cfg_wdata),
      .i_s_axi_cfg_wstrb  (i_s_axi_cfg_wstrb),
      .o_s_axi_cfg_bvalid (o_s_axi_cfg_bvalid),
      .i_s_axi_cfg_bready (i_s_axi_cfg_bready),
      .o_s_axi_cfg_bresp  (o_s_axi_cfg_bresp),
      .i_s_axi_cfg_arvalid(i_s_axi_cfg_arvalid),
      .o_s_axi_cfg_arready(o_s_axi_cfg_arready),
      .i_s_axi_cfg_araddr (i_s_axi_cfg_araddr),
      .i_s_axi_cfg_arprot (i_s_axi_cfg_arprot),
      .o_s_axi_cfg_rvalid (o_s_axi_cfg_rvalid),
      .i_s_axi_cfg_rready (i_s_axi_cfg_rready),
      .o_s_axi_cfg_rdata  (o_s_axi_cfg_rdata),
      .o_s_axi_cfg_rresp  (o_s_axi_cfg_rresp),
      .o_write_ok         (write_ok),
      .o_write_target     (write_target),
      .o_write_word       (write_word),
      .o_wdata            (wdata),
      .i_view             (view),
      .i_bl_store         (bl_store)
  );

  // shadow registers
  always_comb begin
    shadow_nxt = shadow_r;

    if (write_ok) begin
      case (write_target)
        TARGET_MODE: begin
          shadow_nxt.v4_prefix24 = wdata[0];
          shadow_nxt.v6_fold128 = wdata[1];
          shadow_nxt.field = field_mode_e'(wdata[3:2]);
          shadow_nxt.action = action_e'(wdata[5:4]);
        end
        TARGET_WINDOW_MS: begin
          shadow_nxt.window_ms = wdata[$bits(shadow_nxt.window_ms)-1:0];
        end
        TARGET_THRESHOLD: begin
          shadow_nxt.threshold = wdata[$bits(shadow_nxt.threshold)-1:0];
        end
        TARGET_BLOCK_MS: begin
          shadow_nxt.block_ms = wdata;
        end
        TARGET_SCAN_INTERVAL: begin
          shadow_nxt.scan_interval = wdata[$bits(shadow_nxt.scan_interval)-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= BANK_RESET;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // commit
  assign commit_write = write_ok && (write_target == TARGET_CTRL) && wdata[0];
  assign commit_mode_change = (staging.v4_prefix24 != active.v4_prefix24) ||
      (staging.v6_fold128 != active.v6_fold128) || (staging.field != active.field);

  // a key or field change must also wait for a tick, so the new window starts on it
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

  // shm_age ends the window where this flag meets its own tick, so the tick never passes through
  // this unit and back within one cycle. the flag is the apply condition without the tick
  assign o_mode_armed = commit_pending && commit_mode_change && !i_bank_inflight[!bank];

  // window salt
  assign wsalt_write = write_ok && (write_target == TARGET_CTRL) && wdata[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsalt_lo_r <= '0;
      wsalt_hi_r <= '0;
    end else if (write_ok) begin
      if (write_target == TARGET_WSALT_LO) begin
        wsalt_lo_r <= wdata;
      end
      if (write_target == TARGET_WSALT_HI) begin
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

  // blacklist salt
  assign bl_store = i_bl_sw_store || (i_bl_hdr_store && i_s8_insert_req);
  assign bsalt_write = write_ok &&
      ((write_target == TARGET_BSALT_LO) || (write_target == TARGET_BSALT_HI)) && !bl_store;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bsalt_lo_r  <= '0;
      bsalt_hi_r  <= '0;
      bsalt_gen_r <= '0;
    end else if (bsalt_write) begin
      if (write_target == TARGET_BSALT_LO) begin
        bsalt_lo_r <= wdata;
      end
      if (write_target == TARGET_BSALT_HI) begin
        bsalt_hi_r <= wdata;
      end
      bsalt_gen_r <= bsalt_gen_r + BSALT_GEN_W'(1);
    end
  end

  assign o_bsalt = {bsalt_hi_r, bsalt_lo_r};
  assign o_bsalt_gen = bsalt_gen_r;

  // op operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_key_lo_r <= '0;
      op_key_hi_r <= '0;
      op_arg_r <= '0;
      op_bitmap_r <= '0;
    end else if (write_ok) begin
      if (write_target == TARGET_OP_KEY_LO) begin
        op_key_lo_r <= wdata;
      end
      if (write_target == TARGET_OP_KEY_HI) begin
        op_key_hi_r <= wdata;
      end
      if (write_target == TARGET_OP_ARG) begin
        op_arg_r <= wdata;
      end
      if (write_target == TARGET_OP_BITMAP) begin
        op_bitmap_r[write_word] <= wdata;
      end
    end
  end

  // op command and handshake
  assign op_write = write_ok && (write_target == TARGET_OP_CMD);
  assign op_busy_nxt = (op_busy_r && !i_sw_done) || op_write;
  assign op_pending_nxt = (op_pending_r && !i_sw_take) || op_write;
  assign op_done_nxt = !op_write && (op_done_r || i_sw_done);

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
    end else if (op_write) begin
      sw_cmd_r.op <= sw_op_e'(wdata[2:0]);
      sw_cmd_r.key <= {op_key_hi_r, op_key_lo_r};
      sw_cmd_r.arg <= op_arg_r;
      sw_cmd_r.bitmap <= BM_BITS'(op_bitmap_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_res_r <= '0;
    end else if (i_sw_done) begin
      op_res_r <= i_sw_resp;
    end
  end

  assign o_sw_pending = op_pending_r;
  assign o_sw_cmd = sw_cmd_r;

  // counter increments
  always_comb begin
    counter_add = '0;
    counter_add[COUNTER_HEADERS] = ADD_W'(i_hdr_accept);
    counter_add[COUNTER_PASS] = ADD_W'(i_verdict_valid && (i_verdict_action == ACT_PASS));
    counter_add[COUNTER_MARK] = ADD_W'(i_verdict_valid && (i_verdict_action == ACT_MARK));
    counter_add[COUNTER_DROP] = ADD_W'(i_verdict_valid && (i_verdict_action == ACT_DROP));
    counter_add[COUNTER_MIRROR] = ADD_W'(i_verdict_valid && (i_verdict_action == ACT_MIRROR));
    counter_add[COUNTER_EVT_LOSS] = ADD_W'(i_evt_lost);
    counter_add[COUNTER_SCAN_WAIT] = ADD_W'(i_scan_wait);
    counter_add[COUNTER_TIME_STEP] = ADD_W'(i_time_step);

    for (int k = 0; k < RECS_PER_ITEM; k++) begin
      if (i_rec_valid[k] && (i_rec[k].kind == REC_INSERT)) begin
        counter_add[COUNTER_INSERT] = counter_add[COUNTER_INSERT] + ADD_W'(1);
      end
      if (i_rec_valid[k] && (i_rec[k].kind == REC_RELEASE)) begin
        counter_add[COUNTER_RELEASE] = counter_add[COUNTER_RELEASE] + ADD_W'(1);
      end
      if (i_rec_valid[k] && (i_rec[k].kind == REC_OVERFLOW)) begin
        counter_add[COUNTER_OVERFLOW] = counter_add[COUNTER_OVERFLOW] + ADD_W'(1);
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
  assign sticky_clear = (write_ok && (write_target == TARGET_STICKY)) ? wdata[STICKY_W-1:0] : '0;
  assign sticky_nxt = sticky_set | (sticky_r & ~sticky_clear);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else begin
      sticky_r <= sticky_nxt;
    end
  end

  // register view
  always_comb begin
    view = '0;
    view.init_done = i_init_done;
    view.commit_pending = commit_pending;
    view.wsalt_pending = wsalt_pending;
    view.op_busy = op_busy_r;
    view.op_done = op_done_r;
    view.bank = bank;
    view.sticky = sticky_r;
    view.shadow = shadow_r;
    view.active = active;
    view.wsalt = {wsalt_hi_r, wsalt_lo_r};
    view.bsalt = {bsalt_hi_r, bsalt_lo_r};
    view.bsalt_gen = bsalt_gen_r;
    view.op_key = {op_key_hi_r, op_key_lo_r};
    view.op_arg = op_arg_r;
    view.op = sw_cmd_r.op;
    view.op_bitmap = op_bitmap_r;
    view.op_res = op_res_r;
    view.counter = counter_r;
    view.bl_occupancy = i_bl_occupancy;
    view.ms = i_ms;
    view.epoch = i_epoch;
  end

`ifndef SYNTHESIS
  // banks
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_bank_checks
    a_active_bank_fixed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank == 1'(b) |=> $stable(
        o_bank_cfg[b]
    ));
    a_inflight_bank_fixed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_inflight[b] |=> $stable(
        o_bank_cfg[b]
    ));
  end
  a_no_flip_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_inflight[!o_bank] |=> $stable(
      o_bank
  ));
  a_flip_with_armed_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_apply && commit_mode_change) == (o_mode_armed && i_ms_tick));
  a_flip_needs_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_pending |=> $stable(o_bank));

  // software ops
  a_sw_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) op_busy_r |=> !op_busy_r || $stable(
      o_sw_cmd
  ));
  a_pending_inside_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sw_pending |-> op_busy_r);
  a_take_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sw_take |-> o_sw_pending);
  a_done_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sw_done |-> op_busy_r && !o_sw_pending);
  a_sw_op_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_busy_r |-> (o_sw_cmd.op != OP_NONE) && (o_sw_cmd.op != sw_op_e'(OP_RESERVED)));

  // salts
  a_bsalt_empty_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bsalt_write |-> i_bl_occupancy == '0);
  a_bsalt_no_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bsalt_write |-> !bl_store);
  a_wsalt_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_window_end |=> $stable(
      o_wsalt_sel
  ) && $stable(
      o_wsalt
  ));
`endif

endmodule
