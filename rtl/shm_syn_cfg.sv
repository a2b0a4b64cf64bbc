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

  // register port
  logic                                                  write_req;
  /* verilator lint_off UNUSEDSIGNAL */  // the slave only passes these through
  logic         [   CFG_ADDR_W-1:0]                      write_addr;
  logic         [   CFG_DATA_W-1:0]                      write_data;
  logic         [   CFG_STRB_W-1:0]                      write_strb;
  logic         [   CFG_ADDR_W-1:0]                      read_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                  write_error;
  logic                                                  read_req;
  logic         [   CFG_DATA_W-1:0]                      read_data;
  logic                                                  read_error;
  logic                                                  write_sticky;
  logic                                                  write_ctrl;
  logic                                                  write_op_cmd;
  logic                                                  write_commit;

  // shadow settings
  cfg_bank_t                                             shadow;
  logic         [    TIMEOUT_W-1:0]                      shadow_grace_ms;
  logic         [   SLOT_SEC_W-1:0]                      shadow_slot_sec;
  logic         [        KEY_W-1:0]                      shadow_key;
  commit_bank_t                                          shadow_bank;
  sw_cmd_t                                               op_next;

  // banks and commit
  logic                                                  apply_ok;
  logic                                                  commit_pending;
  logic                                                  commit_apply;
  logic                                                  active_bank;
  logic                                                  high_pending;
  logic                                                  high_apply;
  logic                                                  high_sel;
  /* verilator lint_off UNUSEDSIGNAL */  // the stage gives the grace time
  commit_bank_t                                          staged;
  /* verilator lint_on UNUSEDSIGNAL */
  commit_bank_t [    CFG_BANKS-1:0]                      banks;
  logic         [    CFG_BANKS-1:0][   COMMIT_LOW_W-1:0] low_banks;
  logic         [    CFG_BANKS-1:0][  COMMIT_HIGH_W-1:0] high_banks;
  logic         [ COMMIT_LOW_W-1:0]                      low_staged;
  logic         [COMMIT_HIGH_W-1:0]                      high_staged;
  services_t    [    CFG_BANKS-1:0]                      bank_services;
  logic         [    CFG_BANKS-1:0][     SLOT_SEC_W-1:0] bank_slot_sec;
  logic         [    CFG_BANKS-1:0][SCAN_INTERVAL_W-1:0] bank_scan_interval;

  // software ops, counters and flags
  logic                                                  op_busy;
  logic                                                  op_done;
  sw_resp_t                                              op_resp;
  sw_cmd_t                                               sw_cmd;
  logic                                                  clear;
  logic         [     STICKY_W-1:0]                      sticky;
  logic         [     COUNTERS-1:0][        COUNT_W-1:0] counter;
  logic         [   REL_CAUSES-1:0][        COUNT_W-1:0] release_count;
  logic         [DROP_COUNTERS-1:0][        COUNT_W-1:0] drop;
  logic         [        OCC_W-1:0]                      occupancy;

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
      .o_wr_data      (write_data),
      .o_wr_strb      (write_strb),
      .i_wr_error     (write_error),
      .o_rd_req       (read_req),
      .o_rd_addr      (read_addr),
      .i_rd_data      (read_data),
      .i_rd_error     (read_error)
  );

  // registers and decode
  // The addresses, write data and strobes are taken from the port, where the slave passes them
  // through unchanged, so that the read path from the port back to the slave crosses one
  // boundary between layout units less.
  shm_syn_cfg_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_write_req      (write_req),
      .i_write_addr     (i_s_axi_cfg_awaddr),
      .i_write_data     (i_s_axi_cfg_wdata),
      .i_write_strb     (i_s_axi_cfg_wstrb),
      .o_write_error    (write_error),
      .o_write_sticky   (write_sticky),
      .o_write_ctrl     (write_ctrl),
      .o_write_op_cmd   (write_op_cmd),
      .o_write_commit   (write_commit),
      .i_read_addr      (i_s_axi_cfg_araddr),
      .o_read_data      (read_data),
      .o_read_error     (read_error),
      .o_shadow         (shadow),
      .o_shadow_grace_ms(shadow_grace_ms),
      .o_shadow_slot_sec(shadow_slot_sec),
      .o_shadow_key     (shadow_key),
      .o_op_next        (op_next),
      .i_init_done      (i_init_done),
      .i_commit_pending (commit_pending),
      .i_op_busy        (op_busy),
      .i_op_done        (op_done),
      .i_bank           (active_bank),
      .i_grace          (i_grace),
      .i_clear          (clear),
      .i_sticky         (sticky),
      .i_op_cmd         (sw_cmd),
      .i_op_resp        (op_resp),
      .i_counter        (counter),
      .i_release        (release_count),
      .i_drop           (drop),
      .i_occupancy      (occupancy),
      .i_ms             (i_ms),
      .i_slot           (i_slot)
  );

  // bank commit in two halves
  // The halves take the same stage and apply, so they hold one commit between them. The low
  // half gives the pending flag and the active bank.
  assign shadow_bank = '{slot_sec: shadow_slot_sec, grace_ms: shadow_grace_ms, settings: shadow};

  shm_bank_commit #(
      .WIDTH(COMMIT_LOW_W),
      .RESET(COMMIT_LOW_RESET)
  ) u_bank_low (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stage     (write_commit),
      .i_stage_data(shadow_bank[COMMIT_LOW_W-1:0]),
      .i_apply_ok  (apply_ok),
      .o_pending   (commit_pending),
      .o_apply     (commit_apply),
      .o_staged    (low_staged),
      .o_sel       (active_bank),
      .o_bank      (low_banks)
  );

  shm_bank_commit #(
      .WIDTH(COMMIT_HIGH_W),
      .RESET(COMMIT_HIGH_RESET)
  ) u_bank_high (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_stage     (write_commit),
      .i_stage_data(shadow_bank[COMMIT_W-1:COMMIT_LOW_W]),
      .i_apply_ok  (apply_ok),
      .o_pending   (high_pending),
      .o_apply     (high_apply),
      .o_staged    (high_staged),
      .o_sel       (high_sel),
      .o_bank      (high_banks)
  );

  assign staged = {high_staged, low_staged};

  for (genvar b = 0; b < CFG_BANKS; b++) begin : g_bank
    assign banks[b] = {high_banks[b], low_banks[b]};
    assign bank_services[b] = banks[b].settings.service;
    assign bank_slot_sec[b] = banks[b].slot_sec;
    assign bank_scan_interval[b] = banks[b].settings.scan_interval;
    assign o_banks[b] = banks[b].settings;
  end

  assign o_active_bank = active_bank;
  assign o_grace_ms = staged.grace_ms;

  // commit control, key, clear, software ops and sticky flags
  shm_syn_cfg_ctrl u_ctrl (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_write_commit      (write_commit),
      .i_write_ctrl        (write_ctrl),
      .i_write_sticky      (write_sticky),
      .i_write_op_cmd      (write_op_cmd),
      .i_write_data        (i_s_axi_cfg_wdata),
      .i_shadow_services   (shadow.service),
      .i_shadow_key        (shadow_key),
      .i_op_next           (op_next),
      .i_bank_services     (bank_services),
      .i_bank_slot_sec     (bank_slot_sec),
      .i_bank_scan_interval(bank_scan_interval),
      .i_active_bank       (active_bank),
      .i_commit_pending    (commit_pending),
      .i_bank_inflight     (i_bank_inflight),
      .o_apply_ok          (apply_ok),
      .o_slot_sec          (o_slot_sec),
      .o_scan_interval     (o_scan_interval),
      .o_grace_start       (o_grace_start),
      .i_occupancy         (occupancy),
      .i_clear_running     (i_clear_running),
      .o_key               (o_key),
      .o_clear_req         (o_clear_req),
      .o_clear             (clear),
      .o_sw_pending        (o_sw_pending),
      .o_sw_cmd            (sw_cmd),
      .i_sw_taken          (i_sw_taken),
      .i_sw_done           (i_sw_done),
      .i_sw_resp           (i_sw_resp),
      .o_op_busy           (op_busy),
      .o_op_done           (op_done),
      .o_op_resp           (op_resp),
      .i_evt_lost          (i_evt_lost),
      .i_time_step         (i_time_step),
      .o_sticky            (sticky)
  );

  assign o_sw_cmd = sw_cmd;

  // counters and occupancy
  shm_syn_cfg_count u_count (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_verdict_valid(i_verdict_valid),
      .i_decision     (i_decision),
      .i_info         (i_info),
      .i_rec          (i_rec),
      .i_rec_valid    (i_rec_valid),
      .i_refused      (i_refused),
      .i_occupancy_inc(i_occupancy_inc),
      .i_occupancy_dec(i_occupancy_dec),
      .i_hdr_accept   (i_hdr_accept),
      .i_time_step    (i_time_step),
      .i_scan_wait    (i_scan_wait),
      .i_evt_lost     (i_evt_lost),
      .o_counter      (counter),
      .o_release      (release_count),
      .o_drop         (drop),
      .o_occupancy    (occupancy)
  );

  assign o_occupancy = occupancy;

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
  a_halves_agree :
  assert property ({high_pending, high_apply, high_sel} == {commit_pending, commit_apply, active_bank});
`endif

endmodule
