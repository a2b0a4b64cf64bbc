module shm_syn_cfg
  import shm_syn_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // register port
    input  logic                             i_s_axi_cfg_awvalid,
    output logic                             o_s_axi_cfg_awready,
    input  logic       [     CFG_ADDR_W-1:0] i_s_axi_cfg_awaddr,
    input  logic       [     AXI_PROT_W-1:0] i_s_axi_cfg_awprot,
    input  logic                             i_s_axi_cfg_wvalid,
    output logic                             o_s_axi_cfg_wready,
    input  logic       [     CFG_DATA_W-1:0] i_s_axi_cfg_wdata,
    input  logic       [     CFG_STRB_W-1:0] i_s_axi_cfg_wstrb,
    output logic                             o_s_axi_cfg_bvalid,
    input  logic                             i_s_axi_cfg_bready,
    output logic       [     AXI_RESP_W-1:0] o_s_axi_cfg_bresp,
    input  logic                             i_s_axi_cfg_arvalid,
    output logic                             o_s_axi_cfg_arready,
    input  logic       [     CFG_ADDR_W-1:0] i_s_axi_cfg_araddr,
    input  logic       [     AXI_PROT_W-1:0] i_s_axi_cfg_arprot,
    output logic                             o_s_axi_cfg_rvalid,
    input  logic                             i_s_axi_cfg_rready,
    output logic       [     CFG_DATA_W-1:0] o_s_axi_cfg_rdata,
    output logic       [     AXI_RESP_W-1:0] o_s_axi_cfg_rresp,
    // banks, key and maintenance requests
    output cfg_bank_t  [      CFG_BANKS-1:0] o_banks,
    output logic                             o_active_bank,
    input  logic       [      CFG_BANKS-1:0] i_bank_inflight,
    output logic       [     SLOT_SEC_W-1:0] o_slot_sec,
    output logic       [SCAN_INTERVAL_W-1:0] o_scan_interval,
    output logic                             o_grace_start,
    output logic       [      TIMEOUT_W-1:0] o_grace_ms,
    output logic                             o_clear_req,
    output logic       [          KEY_W-1:0] o_key,
    // software ops
    output logic                             o_sw_pending,
    output sw_cmd_t                          o_sw_cmd,
    input  logic                             i_sw_taken,
    input  logic                             i_sw_done,
    input  sw_resp_t                         i_sw_resp,
    // commit stage results at S21
    input  logic                             i_verdict_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // counters read the action, reason, row and mode
    input  decision_t                        i_decision,
    input  item_info_t                       i_info,
    input  record_t    [  RECS_PER_ITEM-1:0] i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [  RECS_PER_ITEM-1:0] i_rec_valid,
    input  logic                             i_refused,
    input  logic                             i_occupancy_inc,
    input  logic       [            WAY_W:0] i_occupancy_dec,
    output logic       [          OCC_W-1:0] o_occupancy,
    // status from the age unit and the event FIFO
    input  logic                             i_init_done,
    input  logic                             i_hdr_accept,
    input  logic                             i_grace,
    input  logic                             i_clear_running,
    input  logic                             i_time_step,
    input  logic                             i_scan_wait,
    input  logic       [     EVT_LOST_W-1:0] i_evt_lost,
    input  logic       [        MS_BITS-1:0] i_ms,
    input  logic       [      SLOT_BITS-1:0] i_slot
);

  localparam int DATA_W = CFG_DATA_W;
  localparam int BANK_W = SLOT_SEC_W + TIMEOUT_W + $bits(cfg_bank_t);
  localparam int ADD_W = $clog2(RECS_PER_ITEM + 1);

  // counters in address order
  localparam int CNT_HEADERS = 0;
  localparam int CNT_COOKIES_SENT = 1;
  localparam int CNT_COOKIES_VALID = 2;
  localparam int CNT_COOKIES_FAILED = 3;
  localparam int CNT_REFUSED = 4;
  localparam int CNT_OPENED = 5;
  localparam int CNT_ESTABLISHED = 6;
  localparam int CNT_LEARNED = 7;
  localparam int CNT_EVT_LOSS = 8;
  localparam int CNT_TIME_STEP = 9;
  localparam int CNT_SCAN_WAIT = 10;

  localparam reason_e [DROP_COUNTERS-1:0] DROP_REASONS = {
    RSN_CLIENT_RESET,
    RSN_OPENING,
    RSN_INVALID,
    RSN_NO_FLOW,
    RSN_BAD_COOKIE,
    RSN_TABLE_FULL,
    RSN_SPOOFED
  };

  localparam logic [BANK_W-1:0] BANK_RESET = {SLOT_SEC_RESET, GRACE_MS_RESET, CFG_BANK_RESET};

  typedef struct packed {
    logic [SLOT_SEC_W-1:0] slot_sec;
    logic [TIMEOUT_W-1:0]  grace_ms;
    cfg_bank_t             settings;
  } bank_t;

  // register port
  logic                                       write_req;
  logic      [   CFG_ADDR_W-1:0]              write_addr;
  logic      [       DATA_W-1:0]              wdata;
  logic      [   CFG_STRB_W-1:0]              write_strb;
  logic                                       write_error;
  logic                                       read_req;
  logic      [   CFG_ADDR_W-1:0]              read_addr;
  logic      [       DATA_W-1:0]              read_data;
  logic                                       read_error;
  logic                                       write_sticky;
  logic                                       write_ctrl;
  logic                                       write_op_cmd;

  // shadow settings
  cfg_bank_t                                  shadow;
  logic      [    TIMEOUT_W-1:0]              shadow_grace_ms;
  logic      [   SLOT_SEC_W-1:0]              shadow_slot_sec;
  logic      [        KEY_W-1:0]              shadow_key;
  bank_t                                      shadow_bank;

  // banks and commit
  logic                                       commit_write;
  logic                                       commit_pending;
  logic                                       commit_apply;
  logic                                       active_bank;
  /* verilator lint_off UNUSEDSIGNAL */  // the stage gives the grace time, the active bank the rest
  bank_t                                      staged;
  bank_t     [    CFG_BANKS-1:0]              banks;
  bank_t                                      active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [     SERVICES-1:0]              service_grace;
  logic                                       grace_needed_r;

  // key
  logic                                       key_write;
  logic      [     SERVICES-1:0]              service_bypass;
  logic                                       key_allowed;
  logic                                       key_accept;
  logic      [        KEY_W-1:0]              key_r;
  logic                                       clear_req_r;

  // software ops
  sw_cmd_t                                    op_next;
  sw_cmd_t                                    sw_cmd_r;
  logic                                       op_busy_r;
  logic                                       op_busy_nxt;
  logic                                       op_pending_r;
  logic                                       op_pending_nxt;
  logic                                       op_done_r;
  logic                                       op_done_nxt;
  sw_resp_t                                   op_resp_r;

  // counters and flags
  logic                                       cookie_failed;
  logic      [     COUNTERS-1:0][  ADD_W-1:0] counter_add;
  logic      [     COUNTERS-1:0][COUNT_W-1:0] counter_r;
  logic      [   REL_CAUSES-1:0][  ADD_W-1:0] release_add;
  logic      [   REL_CAUSES-1:0][COUNT_W-1:0] release_r;
  logic      [DROP_COUNTERS-1:0]              drop_add;
  logic      [DROP_COUNTERS-1:0][COUNT_W-1:0] drop_r;
  logic      [        OCC_W-1:0]              occupancy_r;
  logic      [     STICKY_W-1:0]              sticky_r;
  logic      [     STICKY_W-1:0]              sticky_set;
  logic      [     STICKY_W-1:0]              sticky_clear;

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

  // registers and decode
  shm_syn_cfg_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write_req      (write_req),
      .i_write_addr     (write_addr),
      .i_write_data     (wdata),
      .i_write_strb     (write_strb),
      .o_write_error    (write_error),
      .o_write_sticky   (write_sticky),
      .o_write_ctrl     (write_ctrl),
      .o_write_op_cmd   (write_op_cmd),
      .i_read_addr      (read_addr),
      .o_read_data      (read_data),
      .o_read_error     (read_error),
      .o_shadow         (shadow),
      .o_shadow_grace_ms(shadow_grace_ms),
      .o_shadow_slot_sec(shadow_slot_sec),
      .o_shadow_key     (shadow_key),
      .o_op_next        (op_next),
      .i_init_done      (i_init_done),
      .i_commit_pending (commit_pending),
      .i_op_busy        (op_busy_r),
      .i_op_done        (op_done_r),
      .i_bank           (active_bank),
      .i_grace          (i_grace),
      .i_clear          (i_clear_running || clear_req_r),
      .i_sticky         (sticky_r),
      .i_op_cmd         (sw_cmd_r),
      .i_op_resp        (op_resp_r),
      .i_counter        (counter_r),
      .i_release        (release_r),
      .i_drop           (drop_r),
      .i_occupancy      (occupancy_r),
      .i_ms             (i_ms),
      .i_slot           (i_slot)
  );

  // banks and commit
  assign shadow_bank  = '{slot_sec: shadow_slot_sec, grace_ms: shadow_grace_ms, settings: shadow};
  assign commit_write = write_ctrl && wdata[0];

  shm_bank_commit #(
      .WIDTH(BANK_W),
      .RESET(BANK_RESET)
  ) u_commit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stage     (commit_write),
      .i_stage_data(shadow_bank),
      .i_apply_ok  (!i_bank_inflight[!active_bank]),
      .o_pending   (commit_pending),
      .o_apply     (commit_apply),
      .o_staged    (staged),
      .o_sel       (active_bank),
      .o_bank      (banks)
  );

  assign active = banks[active_bank];

  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_bank_out
    assign o_banks[b] = banks[b].settings;
  end

  assign o_active_bank = active_bank;
  assign o_slot_sec = active.slot_sec;
  assign o_scan_interval = active.settings.scan_interval;

  // grace start
  always_comb begin
    for (int s = 0; s < SERVICES; s++) begin
      service_grace[s] = (shadow.service[s].mode == MODE_PROTECT) &&
          ((active.settings.service[s].mode != MODE_PROTECT) ||
           (shadow.service[s].enable != active.settings.service[s].enable) ||
           (shadow.service[s].ipv4 != active.settings.service[s].ipv4) ||
           (shadow.service[s].prefix_len != active.settings.service[s].prefix_len) ||
           (shadow.service[s].prefix != active.settings.service[s].prefix) ||
           (shadow.service[s].port_lo != active.settings.service[s].port_lo) ||
           (shadow.service[s].port_hi != active.settings.service[s].port_hi));
    end
  end

  // the active bank cannot change while a commit is pending, so the compare is made at the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grace_needed_r <= 1'b0;
    end else if (commit_write) begin
      grace_needed_r <= |service_grace;
    end
  end

  assign o_grace_start = commit_apply && grace_needed_r;
  assign o_grace_ms = staged.grace_ms;

  // key commit
  always_comb begin
    for (int s = 0; s < SERVICES; s++) begin
      service_bypass[s] = !active.settings.service[s].enable ||
          (active.settings.service[s].mode == MODE_BYPASS);
    end
  end

  assign key_write = write_ctrl && wdata[1];
  assign key_allowed = (&service_bypass) && (occupancy_r == '0) && !commit_pending &&
      !i_bank_inflight[!active_bank] && !op_busy_r;
  assign key_accept = key_write && key_allowed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r <= '0;
    end else if (key_accept) begin
      key_r <= shadow_key;
    end
  end

  assign o_key = key_r;

  // clear request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_req_r <= 1'b0;
    end else begin
      clear_req_r <= write_ctrl && wdata[2];
    end
  end

  assign o_clear_req = clear_req_r;

  // op command and handshake
  assign op_busy_nxt = (op_busy_r && !i_sw_done) || write_op_cmd;
  assign op_pending_nxt = (op_pending_r && !i_sw_taken) || write_op_cmd;
  assign op_done_nxt = !write_op_cmd && (op_done_r || i_sw_done);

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
      sw_cmd_r <= op_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_resp_r <= '0;
    end else if (i_sw_done) begin
      op_resp_r <= i_sw_resp;
    end
  end

  assign o_sw_pending = op_pending_r;
  assign o_sw_cmd = sw_cmd_r;

  // counter increments
  assign cookie_failed = (i_decision.reason == RSN_BAD_COOKIE) ||
      (i_decision.reason == RSN_GRACE_PASS) ||
      ((i_decision.reason == RSN_OPENING) && (i_info.row == ROW_IN_ACK) &&
       (i_info.mode == MODE_PROTECT));

  always_comb begin
    counter_add = '0;
    counter_add[CNT_HEADERS] = ADD_W'(i_hdr_accept);
    counter_add[CNT_COOKIES_SENT] = ADD_W'(i_verdict_valid && (i_decision.action == ACT_SYNACK));
    counter_add[CNT_COOKIES_VALID] = ADD_W'(i_verdict_valid &&
                                            ((i_decision.reason == RSN_COOKIE_VALID) ||
                                             (i_decision.reason == RSN_OPEN_AGAIN) ||
                                             (i_decision.reason == RSN_REUSED) ||
                                             (i_decision.reason == RSN_TABLE_FULL)));
    counter_add[CNT_COOKIES_FAILED] = ADD_W'(i_verdict_valid && cookie_failed);
    counter_add[CNT_REFUSED] = ADD_W'(i_refused);
    counter_add[CNT_OPENED] = ADD_W'(i_verdict_valid && (i_decision.action == ACT_OPEN));
    counter_add[CNT_ESTABLISHED] = ADD_W'(i_verdict_valid &&
                                          (i_decision.reason == RSN_ESTABLISHED));
    counter_add[CNT_EVT_LOSS] = ADD_W'(i_evt_lost);
    counter_add[CNT_TIME_STEP] = ADD_W'(i_time_step);
    counter_add[CNT_SCAN_WAIT] = ADD_W'(i_scan_wait);

    release_add = '0;
    for (int k = 0; k < RECS_PER_ITEM; k++) begin
      if (i_rec_valid[k] && (i_rec[k].kind == REC_INSERT) &&
          (i_rec[k].cause == CAUSE_INS_LEARNED)) begin
        counter_add[CNT_LEARNED] = counter_add[CNT_LEARNED] + ADD_W'(1);
      end
      for (int c = 0; c < REL_CAUSES; c++) begin
        if (i_rec_valid[k] && (i_rec[k].kind == REC_RELEASE) && (i_rec[k].cause == 4'(c))) begin
          release_add[c] = release_add[c] + ADD_W'(1);
        end
      end
    end

    for (int d = 0; d < DROP_COUNTERS; d++) begin
      drop_add[d] = i_verdict_valid && (i_decision.action == ACT_DROP) &&
          (i_decision.reason == DROP_REASONS[d]);
    end
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        counter_r[c] <= '0;
      end else if (counter_add[c] != '0) begin
        counter_r[c] <= counter_r[c] + COUNT_W'(counter_add[c]);
      end
    end
  end

  for (genvar c = 0; c < REL_CAUSES; c++) begin : g_release
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        release_r[c] <= '0;
      end else if (release_add[c] != '0) begin
        release_r[c] <= release_r[c] + COUNT_W'(release_add[c]);
      end
    end
  end

  for (genvar d = 0; d < DROP_COUNTERS; d++) begin : g_drop
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        drop_r[d] <= '0;
      end else if (drop_add[d]) begin
        drop_r[d] <= drop_r[d] + COUNT_W'(1);
      end
    end
  end

  // occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
    end else if ((WAY_W + 1)'(i_occupancy_inc) != i_occupancy_dec) begin
      occupancy_r <= occupancy_r + OCC_W'(i_occupancy_inc) - OCC_W'(i_occupancy_dec);
    end
  end

  assign o_occupancy = occupancy_r;

  // sticky flags
  assign sticky_set[STICKY_EVT_LOST] = (i_evt_lost != '0);
  assign sticky_set[STICKY_TIME_STEP] = i_time_step;
  assign sticky_set[STICKY_KEY_REFUSED] = key_write && !key_allowed;
  assign sticky_clear = write_sticky ? wdata[STICKY_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sticky_r <= '0;
    end else begin
      sticky_r <= sticky_set | (sticky_r & ~sticky_clear);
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

  // commit
  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_bank_checks
    a_active_bank_fixed :
    assert property (o_active_bank == 1'(b) |=> $stable(o_banks[b]));
    a_inflight_bank_fixed :
    assert property (i_bank_inflight[b] |=> $stable(o_banks[b]));
    a_bank_in_range :
    assert property (banks[b].settings.handshake_ms != '0 && banks[b].settings.idle_ms != '0 &&
                     banks[b].settings.close_ms != '0 &&
                     banks[b].slot_sec >= SLOT_SEC_W'(SLOT_SEC_MIN) &&
                     banks[b].slot_sec <= SLOT_SEC_W'(SLOT_SEC_MAX) &&
                     banks[b].settings.scan_interval >= SCAN_INTERVAL_W'(SCAN_INTERVAL_MIN) &&
                     banks[b].settings.scan_interval <= SCAN_INTERVAL_W'(SCAN_INTERVAL_MAX));
  end
  a_no_switch_in_flight :
  assert property (i_bank_inflight[!o_active_bank] |=> $stable(o_active_bank));
  a_switch_needs_commit :
  assert property (!commit_pending |=> $stable(o_active_bank));
  a_grace_at_commit :
  assert property (o_grace_start |-> commit_apply);

  // key
  a_key_fixed :
  assert property (!key_accept |=> $stable(o_key));
  a_key_empty_table :
  assert property (key_accept |-> (occupancy_r == '0) && !i_bank_inflight[!o_active_bank]);

  // software ops, one outstanding
  a_op_one_outstanding :
  assert property (write_op_cmd |-> !op_busy_r);
  a_sw_cmd_stable :
  assert property (op_busy_r |=> !op_busy_r || $stable(o_sw_cmd));
  a_pending_inside_busy :
  assert property (o_sw_pending |-> op_busy_r);
  a_taken_when_pending :
  assert property (i_sw_taken |-> o_sw_pending);
  a_done_after_taken :
  assert property (i_sw_done |-> op_busy_r && !o_sw_pending);
  a_sw_op_valid :
  assert property (op_busy_r |-> (o_sw_cmd.op != OP_NONE) && (o_sw_cmd.op <= OP_READ));

  // occupancy
  a_occupancy_no_underflow :
  assert property (OCC_W'(i_occupancy_dec) <= occupancy_r + OCC_W'(i_occupancy_inc));
  a_occupancy_bounded :
  assert property (32'(occupancy_r) <= ENTRIES);
`endif

endmodule
