module shm_syn_top
  import shm_syn_pkg::*;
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

  // stages of the top's own registers
  localparam int STAGE_INFO = STAGE_CLASS + 2;
  localparam int STAGE_FLOW_INFO = STAGE_MAC;
  localparam int STAGE_SIDE_READ = STAGE_COMMIT;
  localparam int STAGE_OUT = STAGE_WRITE;
  localparam int STAGE_LAST = VERDICT_LATENCY;
  localparam int INFLIGHT_W = $clog2(STAGE_LAST + 1);

  if (STAGE_LAST != STAGE_OUT + 2 || STAGE_READ != STAGE_FLOW_HASH || VFIFO_DEPTH < INFLIGHT_MAX ||
      SIDE_DEPTH <= STAGE_SIDE_READ - STAGE_INFO) begin : g_stage_check
    $error("shm_syn_top: stage constants do not match the pipeline");
  end

  // what every stage carries
  typedef struct packed {
    item_kind_e        kind;
    logic [SEQ_W-1:0]  seq;
    logic              bank;
    logic [SIDE_W-1:0] side;
  } tag_t;

  // context that the flow table takes at its read stage
  typedef struct packed {
    logic [MS_BITS-1:0]    ms;
    logic                  slot_parity;
    logic                  grace;
    logic                  clear;
    logic [SCAN_POS_W-1:0] maint_pos;
  } body_t;

  // what the verdict and the counters need of the item info after the flow has it
  typedef struct packed {
    row_e             row;
    logic             outbound;
    logic [SVC_W-1:0] service;
    logic             lookup;
    mode_e            mode;
  } tail_t;

  // unit connections
  cfg_bank_t  [      CFG_BANKS-1:0] banks;
  logic                             active_bank;
  logic       [      CFG_BANKS-1:0] bank_inflight;
  logic       [          KEY_W-1:0] key;
  logic       [     SLOT_SEC_W-1:0] slot_sec;
  logic       [      TIMEOUT_W-1:0] grace_ms;
  logic                             grace_start;
  logic                             clear_req;
  logic                             sw_pending;
  sw_cmd_t                          sw_cmd;
  logic                             sw_taken;

  logic                             hdr_accept;
  logic                             item_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // bank and sequence number are sampled here
  item_ctx_t                        age_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             init_done;
  logic       [        MS_BITS-1:0] ms_now;
  logic       [      SLOT_BITS-1:0] slot_now;
  logic                             grace_running;
  logic                             clear_running;
  logic                             time_step;
  logic                             scan_wait;

  logic                             class_valid;
  item_info_t                       class_info;
  sip_msg_t                         class_msg;
  tuple_t                           class_tuple;
  logic                             class_hash_needed;
  logic                             class_mac_needed;

  logic                             flow_hash_valid;
  logic       [         HASH_W-1:0] flow_hash;
  logic                             mac_valid;
  logic       [         HASH_W-1:0] mac;

  logic                             flow_valid;
  decision_t                        flow_decision;
  logic       [  RECS_PER_ITEM-1:0] flow_rec_valid;
  record_t    [  RECS_PER_ITEM-1:0] flow_rec;
  logic       [  RECS_PER_ITEM-1:0] flow_rec_tuple;
  logic                             flow_sw_done;
  sw_resp_t                         flow_sw_resp;
  logic                             flow_refused;
  logic                             flow_occupancy_inc;
  logic       [            WAY_W:0] flow_occupancy_dec;
  logic       [          OCC_W-1:0] occupancy;
  item_info_t                       counter_info;
  logic       [SCAN_INTERVAL_W-1:0] scan_interval;

  record_t    [  RECS_PER_ITEM-1:0] out_rec;
  logic       [    EVT_COUNT_W-1:0] evt_count;
  logic       [     EVT_LOST_W-1:0] evt_lost;
  logic                             event_tvalid;
  logic                             axi_awready;
  logic                             axi_wready;
  logic                             axi_bvalid;
  logic                             axi_arready;
  logic                             axi_rvalid;

  // pipeline registers
  logic       [       STAGE_LAST:1] valid_r;
  tag_t                             tag                [                1:STAGE_LAST];
  tag_t                             tag_in             [                1:STAGE_LAST];
  body_t                            body               [                1:STAGE_READ];
  body_t                            body_in            [                1:STAGE_READ];
  item_info_t                       info               [STAGE_INFO+1:STAGE_FLOW_INFO];
  item_info_t                       info_in            [STAGE_INFO+1:STAGE_FLOW_INFO];
  tail_t                            tail               [ STAGE_FLOW_INFO+1:STAGE_OUT];
  tail_t                            tail_in            [ STAGE_FLOW_INFO+1:STAGE_OUT];
  desc_t                            desc_r;
  logic       [      SLOT_BITS-1:0] slot_r;

  logic       [          SEQ_W-1:0] seq_r;
  logic       [         SIDE_W-1:0] side_count_r;
  logic       [     INFLIGHT_W-1:0] hdr_inflight;
  item_ctx_t                        flow_ctx;

  verdict_t                         verdict_out;
  verdict_t                         verdict_s22_r;
  verdict_t                         verdict_s23_r;
  logic                             verdict_valid;

  logic                             side_wr_en;
  logic                             side_rd_en;
  tuple_t                           side_rd_data;

  // header sequence and side buffer index
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
      side_count_r <= '0;
    end else begin
      if (hdr_accept) begin
        seq_r <= seq_r + SEQ_W'(1);
      end
      if (item_valid) begin
        side_count_r <= side_count_r + SIDE_W'(1);
      end
    end
  end

  // descriptor and slot into s1
  always_ff @(posedge i_clk) begin
    if (hdr_accept) begin
      desc_r <= desc_t'(i_s_axis_desc_tdata);
    end
    if (hdr_accept) begin
      slot_r <= age_ctx.slot;
    end
  end

  // stage inputs
  always_comb begin
    tag_in[1].kind = age_ctx.kind;
    tag_in[1].seq  = hdr_accept ? seq_r : '0;
    tag_in[1].bank = active_bank;
    tag_in[1].side = side_count_r;
    for (int k = 2; k <= STAGE_LAST; k++) begin
      tag_in[k] = tag[k-1];
    end

    body_in[1].ms = age_ctx.ms;
    body_in[1].slot_parity = age_ctx.slot[0];
    body_in[1].grace = age_ctx.grace;
    body_in[1].clear = age_ctx.clear;
    body_in[1].maint_pos = age_ctx.maint_pos;
    for (int k = 2; k <= STAGE_READ; k++) begin
      body_in[k] = body[k-1];
    end

    info_in[STAGE_INFO+1] = class_info;
    for (int k = STAGE_INFO + 2; k <= STAGE_FLOW_INFO; k++) begin
      info_in[k] = info[k-1];
    end

    tail_in[STAGE_FLOW_INFO+1].row = info[STAGE_FLOW_INFO].row;
    tail_in[STAGE_FLOW_INFO+1].outbound = info[STAGE_FLOW_INFO].outbound;
    tail_in[STAGE_FLOW_INFO+1].service = info[STAGE_FLOW_INFO].service;
    tail_in[STAGE_FLOW_INFO+1].lookup = info[STAGE_FLOW_INFO].lookup;
    tail_in[STAGE_FLOW_INFO+1].mode = info[STAGE_FLOW_INFO].mode;
    for (int k = STAGE_FLOW_INFO + 2; k <= STAGE_OUT; k++) begin
      tail_in[k] = tail[k-1];
    end
  end

  // valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGE_LAST-1:1], item_valid};
    end
  end

  // data registers load only behind a valid item
  for (genvar k = 1; k <= STAGE_LAST; k++) begin : g_tag
    tag_t tag_r;
    logic load;

    assign load = (k == 1) ? item_valid : valid_r[k-1];

    always_ff @(posedge i_clk) begin
      if (load) begin
        tag_r <= tag_in[k];
      end
    end

    assign tag[k] = tag_r;
  end

  for (genvar k = 1; k <= STAGE_READ; k++) begin : g_body
    body_t body_r;
    logic  load;

    assign load = (k == 1) ? item_valid : valid_r[k-1];

    always_ff @(posedge i_clk) begin
      if (load) begin
        body_r <= body_in[k];
      end
    end

    assign body[k] = body_r;
  end

  for (genvar k = STAGE_INFO + 1; k <= STAGE_FLOW_INFO; k++) begin : g_info
    item_info_t info_r;

    always_ff @(posedge i_clk) begin
      if (valid_r[k-1]) begin
        info_r <= info_in[k];
      end
    end

    assign info[k] = info_r;
  end

  for (genvar k = STAGE_FLOW_INFO + 1; k <= STAGE_OUT; k++) begin : g_tail
    tail_t tail_r;

    always_ff @(posedge i_clk) begin
      if (valid_r[k-1]) begin
        tail_r <= tail_in[k];
      end
    end

    assign tail[k] = tail_r;
  end

  // headers and bank users in flight, the latter up to the records at s21
  always_comb begin
    hdr_inflight  = '0;
    bank_inflight = '0;
    for (int k = 1; k <= STAGE_LAST; k++) begin
      hdr_inflight += INFLIGHT_W'(valid_r[k] && (tag[k].kind == ITEM_HDR));
    end
    for (int k = 1; k <= STAGE_OUT; k++) begin
      if (valid_r[k]) begin
        bank_inflight[tag[k].bank] = 1'b1;
      end
    end
  end

  // s1 to s3 classification
  shm_syn_class u_class (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_r[STAGE_CLASS]),
      .i_kind       (tag[STAGE_CLASS].kind),
      .i_desc       (desc_r),
      .i_sw         (sw_cmd),
      .i_slot       (slot_r),
      .i_grace      (body[STAGE_CLASS].grace),
      .i_services   (banks[tag[STAGE_CLASS].bank].service),
      .i_port_inside(banks[tag[STAGE_CLASS].bank].port_inside),
      .i_mss_table  (banks[tag[STAGE_CLASS].bank].mss_table),
      .o_valid      (class_valid),
      .o_info       (class_info),
      .o_msg        (class_msg),
      .o_tuple      (class_tuple),
      .o_hash_needed(class_hash_needed),
      .o_mac_needed (class_mac_needed)
  );

  // s3 to s19 hashes
  shm_syn_sip u_sip (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_key       (key),
      .i_valid     (class_valid && class_hash_needed),
      .i_mac_valid (class_valid && class_mac_needed),
      .i_msg       (class_msg),
      .o_flow_valid(flow_hash_valid),
      .o_flow_hash (flow_hash),
      .o_mac_valid (mac_valid),
      .o_mac       (mac)
  );

  // tuple side buffer
  // The tuple is written at S3 and read for the records at S20, so it skips 17 pipeline
  // registers of 288 bits.
  assign side_wr_en = class_valid && class_hash_needed;
  assign side_rd_en = valid_r[STAGE_SIDE_READ] && tail[STAGE_SIDE_READ].lookup;

  shm_rf_1r1w #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(TUPLE_W)
  ) u_side (
      .i_clk    (i_clk),
      .i_rd_en  (side_rd_en),
      .i_rd_addr(tag[STAGE_SIDE_READ].side),
      .o_rd_data(side_rd_data),
      .i_wr_en  (side_wr_en),
      .i_wr_addr(tag[STAGE_INFO].side),
      .i_wr_data(class_tuple),
      .i_wr_mask('1)
  );

  // s17 to s21 flow table
  // only the slot parity reaches the flow table, which puts it into the cookie of a SYN
  always_comb begin
    flow_ctx = '0;
    flow_ctx.kind = tag[STAGE_READ].kind;
    flow_ctx.ms = body[STAGE_READ].ms;
    flow_ctx.slot[0] = body[STAGE_READ].slot_parity;
    flow_ctx.bank = tag[STAGE_READ].bank;
    flow_ctx.grace = body[STAGE_READ].grace;
    flow_ctx.clear = body[STAGE_READ].clear;
    flow_ctx.maint_pos = body[STAGE_READ].maint_pos;
    flow_ctx.seq = tag[STAGE_READ].seq;
  end

  shm_syn_flow u_flow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (valid_r[STAGE_READ]),
      .i_ctx          (flow_ctx),
      .i_lookup       (info[STAGE_READ].lookup),
      .i_flow_hash    (flow_hash),
      .i_info         (info[STAGE_FLOW_INFO]),
      .i_mac          (mac),
      .i_handshake_ms (banks[tag[STAGE_FLOW_INFO].bank].handshake_ms),
      .i_idle_ms      (banks[tag[STAGE_FLOW_INFO].bank].idle_ms),
      .i_close_ms     (banks[tag[STAGE_FLOW_INFO].bank].close_ms),
      .o_valid        (flow_valid),
      .o_decision     (flow_decision),
      .o_rec_valid    (flow_rec_valid),
      .o_rec          (flow_rec),
      .o_rec_tuple    (flow_rec_tuple),
      .o_sw_done      (flow_sw_done),
      .o_sw_resp      (flow_sw_resp),
      .o_refused      (flow_refused),
      .o_occupancy_inc(flow_occupancy_inc),
      .o_occupancy_dec(flow_occupancy_dec)
  );

  // s21 records with their tuples
  always_comb begin
    out_rec = flow_rec;
    for (int r = 0; r < RECS_PER_ITEM; r++) begin
      if (flow_rec_tuple[r]) begin
        out_rec[r].tuple = side_rd_data;
      end
    end
  end

  // the counters read the row and mode of a header
  always_comb begin
    counter_info = '0;
    counter_info.row = tail[STAGE_OUT].row;
    counter_info.mode = tail[STAGE_OUT].mode;
  end

  // s21 verdict formation
  always_comb begin
    verdict_out = '0;
    verdict_out.seq = tag[STAGE_OUT].seq;
    verdict_out.service = tail[STAGE_OUT].service;
    verdict_out.column = flow_decision.column;
    verdict_out.row = tail[STAGE_OUT].row;
    verdict_out.reason = flow_decision.reason;
    verdict_out.action = flow_decision.action;
    verdict_out.outbound = tail[STAGE_OUT].outbound;
    verdict_out.sack_ok = flow_decision.sack_ok;
    verdict_out.wscale = flow_decision.wscale;
    verdict_out.mss = flow_decision.mss;
    verdict_out.value = flow_decision.value;
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[STAGE_OUT] && (tag[STAGE_OUT].kind == ITEM_HDR)) begin
      verdict_s22_r <= verdict_out;
    end
    if (valid_r[STAGE_OUT+1] && (tag[STAGE_OUT+1].kind == ITEM_HDR)) begin
      verdict_s23_r <= verdict_s22_r;
    end
  end

  // s23 verdict out and input credit
  assign verdict_valid = valid_r[STAGE_LAST] && (tag[STAGE_LAST].kind == ITEM_HDR);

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
      .i_verdict_valid        (verdict_valid),
      .i_verdict              (verdict_s23_r),
      .o_m_axis_verdict_tvalid(o_m_axis_verdict_tvalid),
      .i_m_axis_verdict_tready(i_m_axis_verdict_tready),
      .o_m_axis_verdict_tdata (o_m_axis_verdict_tdata)
  );

  // events
  shm_evt #(
      .WIDTH  (EVENT_W),
      .DEPTH  (EFIFO_DEPTH),
      .LANES  (RECS_PER_ITEM),
      .USE_RAM(1'b1)
  ) u_evt (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_rec                (out_rec),
      .i_rec_valid          (flow_rec_valid),
      .o_m_axis_event_tvalid(event_tvalid),
      .i_m_axis_event_tready(i_m_axis_event_tready),
      .o_m_axis_event_tdata (o_m_axis_event_tdata),
      .o_count              (evt_count),
      .o_lost               (evt_lost)
  );

  assign o_m_axis_event_tvalid = i_rst_n && event_tvalid;

  // time, slots and slot arbitration
  shm_syn_age u_age (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_time_ns           (i_time_ns),
      .i_s_axis_desc_tvalid(i_s_axis_desc_tvalid),
      .i_desc_ready        (o_s_axis_desc_tready),
      .i_sw_pending        (sw_pending),
      .i_evt_count         (evt_count),
      .i_slot_sec          (slot_sec),
      .i_scan_interval     (scan_interval),
      .i_grace_start       (grace_start),
      .i_grace_ms          (grace_ms),
      .i_clear_req         (clear_req),
      .o_hdr_accept        (hdr_accept),
      .o_sw_taken          (sw_taken),
      .o_item_valid        (item_valid),
      .o_ctx               (age_ctx),
      .o_init_done         (init_done),
      .o_ms                (ms_now),
      .o_slot              (slot_now),
      .o_grace             (grace_running),
      .o_clear_running     (clear_running),
      .o_time_step         (time_step),
      .o_scan_wait         (scan_wait)
  );

  // registers
  shm_syn_cfg u_cfg (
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
      .o_banks            (banks),
      .o_active_bank      (active_bank),
      .i_bank_inflight    (bank_inflight),
      .o_slot_sec         (slot_sec),
      .o_scan_interval    (scan_interval),
      .o_grace_start      (grace_start),
      .o_grace_ms         (grace_ms),
      .o_clear_req        (clear_req),
      .o_key              (key),
      .o_sw_pending       (sw_pending),
      .o_sw_cmd           (sw_cmd),
      .i_sw_taken         (sw_taken),
      .i_sw_done          (flow_sw_done),
      .i_sw_resp          (flow_sw_resp),
      .i_verdict_valid    (valid_r[STAGE_OUT] && (tag[STAGE_OUT].kind == ITEM_HDR)),
      .i_decision         (flow_decision),
      .i_info             (counter_info),
      .i_rec              (flow_rec),
      .i_rec_valid        (flow_rec_valid),
      .i_refused          (flow_refused),
      .i_occupancy_inc    (flow_occupancy_inc),
      .i_occupancy_dec    (flow_occupancy_dec),
      .o_occupancy        (occupancy),
      .i_init_done        (init_done),
      .i_hdr_accept       (hdr_accept),
      .i_grace            (grace_running),
      .i_clear_running    (clear_running),
      .i_time_step        (time_step),
      .i_scan_wait        (scan_wait),
      .i_evt_lost         (evt_lost),
      .i_ms               (ms_now),
      .i_slot             (slot_now)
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

  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); quiet_in_reset :
  assert property (disable iff (1'b0)
    !i_rst_n |-> !o_s_axis_desc_tready && !o_m_axis_verdict_tvalid && !o_m_axis_event_tvalid);

  // units keep the stage numbers
  class_at_s3 :
  assert property (class_valid == valid_r[STAGE_INFO]);
  flow_hash_at_read :
  assert property (flow_hash_valid == (valid_r[STAGE_READ] && info[STAGE_READ].lookup));
  mac_at_flow_info :
  assert property (mac_valid |-> valid_r[STAGE_FLOW_INFO] && info[STAGE_FLOW_INFO].mac_needed);
  flow_at_out :
  assert property (flow_valid == valid_r[STAGE_OUT]);

  // low power
  unprotected_makes_no_hash :
  assert property (class_valid && (class_info.row == ROW_NONE) && (tag[STAGE_INFO].kind == ITEM_HDR)
                   |-> !class_hash_needed && !class_mac_needed);
  tuple_only_for_lookup :
  assert property (flow_valid && (flow_rec_tuple != '0) |-> tail[STAGE_OUT].lookup);

  // records and software ops
  sw_done_for_sw :
  assert property (flow_sw_done |-> flow_valid && (tag[STAGE_OUT].kind == ITEM_SW));
  records_behind_item :
  assert property ((flow_rec_valid != '0) |-> flow_valid);
  occupancy_range :
  assert property (occupancy <= OCC_W'(ENTRIES));
  no_verdict_for_ops :
  assert property (verdict_valid |-> tag[STAGE_LAST].kind == ITEM_HDR);
`endif

endmodule
