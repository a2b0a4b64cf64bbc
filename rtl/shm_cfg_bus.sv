module shm_cfg_bus
  import shm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // register port
    input  logic                           i_s_axi_cfg_awvalid,
    output logic                           o_s_axi_cfg_awready,
    input  logic          [CFG_ADDR_W-1:0] i_s_axi_cfg_awaddr,
    input  logic          [AXI_PROT_W-1:0] i_s_axi_cfg_awprot,
    input  logic                           i_s_axi_cfg_wvalid,
    output logic                           o_s_axi_cfg_wready,
    input  logic          [CFG_DATA_W-1:0] i_s_axi_cfg_wdata,
    input  logic          [CFG_STRB_W-1:0] i_s_axi_cfg_wstrb,
    output logic                           o_s_axi_cfg_bvalid,
    input  logic                           i_s_axi_cfg_bready,
    output logic          [AXI_RESP_W-1:0] o_s_axi_cfg_bresp,
    input  logic                           i_s_axi_cfg_arvalid,
    output logic                           o_s_axi_cfg_arready,
    input  logic          [CFG_ADDR_W-1:0] i_s_axi_cfg_araddr,
    input  logic          [AXI_PROT_W-1:0] i_s_axi_cfg_arprot,
    output logic                           o_s_axi_cfg_rvalid,
    input  logic                           i_s_axi_cfg_rready,
    output logic          [CFG_DATA_W-1:0] o_s_axi_cfg_rdata,
    output logic          [AXI_RESP_W-1:0] o_s_axi_cfg_rresp,
    // decoded write
    output logic                           o_write_ok,
    output write_target_e                  o_write_target,
    output logic          [ OP_WORD_W-1:0] o_write_word,
    output logic          [CFG_DATA_W-1:0] o_wdata,
    // register state
    input  cfg_view_t                      i_view,
    input  logic                           i_bl_store
);

  localparam int ADDR_W = CFG_ADDR_W;
  localparam int DATA_W = CFG_DATA_W;
  localparam int RES_BITMAP_W = OP_BITMAP_WORDS * DATA_W;

  // register addresses
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_STICKY = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h00C;
  localparam logic [ADDR_W-1:0] ADDR_MODE = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_WINDOW_MS = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_THRESHOLD = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_BLOCK_MS = 12'h01C;
  localparam logic [ADDR_W-1:0] ADDR_SCAN_INTERVAL = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_MODE = 12'h030;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_WINDOW_MS = 12'h034;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_THRESHOLD = 12'h038;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_BLOCK_MS = 12'h03C;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_SCAN_INTERVAL = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_WSALT_LO = 12'h050;
  localparam logic [ADDR_W-1:0] ADDR_WSALT_HI = 12'h054;
  localparam logic [ADDR_W-1:0] ADDR_BSALT_LO = 12'h058;
  localparam logic [ADDR_W-1:0] ADDR_BSALT_HI = 12'h05C;
  localparam logic [ADDR_W-1:0] ADDR_BSALT_GEN = 12'h060;
  localparam logic [ADDR_W-1:0] ADDR_OP_KEY_LO = 12'h080;
  localparam logic [ADDR_W-1:0] ADDR_OP_KEY_HI = 12'h084;
  localparam logic [ADDR_W-1:0] ADDR_OP_ARG = 12'h088;
  localparam logic [ADDR_W-1:0] ADDR_OP_CMD = 12'h08C;
  localparam logic [ADDR_W-1:0] ADDR_OP_BITMAP0 = 12'h090;
  localparam logic [ADDR_W-1:0] ADDR_OP_BITMAP1 = 12'h094;
  localparam logic [ADDR_W-1:0] ADDR_OP_BITMAP2 = 12'h098;
  localparam logic [ADDR_W-1:0] ADDR_OP_BITMAP3 = 12'h09C;
  localparam logic [ADDR_W-1:0] ADDR_OP_STATUS = 12'h0A0;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_EXPIRY = 12'h0A4;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_SLOT = 12'h0A8;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_BITMAP0 = 12'h0B0;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_BITMAP1 = 12'h0B4;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_BITMAP2 = 12'h0B8;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_BITMAP3 = 12'h0BC;
  localparam logic [ADDR_W-1:0] ADDR_CNT_HEADERS = 12'h100;
  localparam logic [ADDR_W-1:0] ADDR_CNT_PASS = 12'h104;
  localparam logic [ADDR_W-1:0] ADDR_CNT_MARK = 12'h108;
  localparam logic [ADDR_W-1:0] ADDR_CNT_DROP = 12'h10C;
  localparam logic [ADDR_W-1:0] ADDR_CNT_MIRROR = 12'h110;
  localparam logic [ADDR_W-1:0] ADDR_CNT_INSERT = 12'h114;
  localparam logic [ADDR_W-1:0] ADDR_CNT_RELEASE = 12'h118;
  localparam logic [ADDR_W-1:0] ADDR_CNT_OVERFLOW = 12'h11C;
  localparam logic [ADDR_W-1:0] ADDR_CNT_EVT_LOSS = 12'h120;
  localparam logic [ADDR_W-1:0] ADDR_CNT_SCAN_WAIT = 12'h124;
  localparam logic [ADDR_W-1:0] ADDR_CNT_TIME_STEP = 12'h128;
  localparam logic [ADDR_W-1:0] ADDR_BL_OCCUPANCY = 12'h12C;
  localparam logic [ADDR_W-1:0] ADDR_MS_NOW = 12'h130;
  localparam logic [ADDR_W-1:0] ADDR_EPOCH = 12'h134;

  // fixed values
  localparam logic [23:0] ID_BLOCK = 24'h53_4344;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd0;
  localparam logic [DATA_W-1:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};
  localparam logic [CFG_STRB_W-1:0] STRB_FULL = '1;
  localparam logic [1:0] FIELD_RESERVED = 2'd3;
  localparam logic [2:0] OP_RESERVED = 3'd7;
  localparam logic [DATA_W-1:0] WINDOW_LOW = DATA_W'(WINDOW_MS_MIN);
  localparam logic [DATA_W-1:0] WINDOW_HIGH = DATA_W'(WINDOW_MS_MAX);
  localparam logic [DATA_W-1:0] THRESHOLD_HIGH = DATA_W'(BM_BITS);
  localparam logic [DATA_W-1:0] SCAN_LOW = DATA_W'(SCAN_INTERVAL_MIN);
  localparam logic [DATA_W-1:0] SCAN_HIGH = DATA_W'(SCAN_INTERVAL_MAX);

  // slave requests
  logic                             write_take;
  logic          [      ADDR_W-1:0] write_addr;
  logic          [      DATA_W-1:0] wdata;
  logic          [  CFG_STRB_W-1:0] write_strb;
  logic                             read_take;
  logic          [      ADDR_W-1:0] read_addr;

  // write decode
  write_target_e                    write_target;
  logic                             write_error;
  logic                             write_ok;
  logic                             salt_target;
  logic                             response_error;

  // read decode
  logic          [      DATA_W-1:0] read_value;
  logic                             read_error;
  logic          [      DATA_W-1:0] shadow_mode;
  logic          [      DATA_W-1:0] active_mode;
  logic          [RES_BITMAP_W-1:0] res_bitmap;

  // axi handshakes
  shm_axil_slave #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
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
      .o_wr_req       (write_take),
      .o_wr_addr      (write_addr),
      .o_wr_data      (wdata),
      .o_wr_strb      (write_strb),
      .i_wr_error     (response_error),
      .o_rd_req       (read_take),
      .o_rd_addr      (read_addr),
      .i_rd_data      (read_value),
      .i_rd_error     (read_error)
  );

  // write decode
  always_comb begin
    write_target = TARGET_NONE;
    write_error  = 1'b0;

    case (write_addr)
      ADDR_STICKY: begin
        write_target = TARGET_STICKY;
      end
      ADDR_CTRL: begin
        write_target = TARGET_CTRL;
        write_error  = wdata[0] && i_view.commit_pending;
      end
      ADDR_MODE: begin
        write_target = TARGET_MODE;
        write_error  = (wdata[3:2] == FIELD_RESERVED) || (wdata[5:4] == ACT_PASS);
      end
      ADDR_WINDOW_MS: begin
        write_target = TARGET_WINDOW_MS;
        write_error  = (wdata < WINDOW_LOW) || (wdata > WINDOW_HIGH);
      end
      ADDR_THRESHOLD: begin
        write_target = TARGET_THRESHOLD;
        write_error  = (wdata == '0) || (wdata > THRESHOLD_HIGH);
      end
      ADDR_BLOCK_MS: begin
        write_target = TARGET_BLOCK_MS;
        write_error  = (wdata == '0) || wdata[DATA_W-1];
      end
      ADDR_SCAN_INTERVAL: begin
        write_target = TARGET_SCAN_INTERVAL;
        write_error  = (wdata < SCAN_LOW) || (wdata > SCAN_HIGH);
      end
      ADDR_WSALT_LO: begin
        write_target = TARGET_WSALT_LO;
      end
      ADDR_WSALT_HI: begin
        write_target = TARGET_WSALT_HI;
      end
      ADDR_BSALT_LO: begin
        write_target = TARGET_BSALT_LO;
        write_error  = (i_view.bl_occupancy != '0);
      end
      ADDR_BSALT_HI: begin
        write_target = TARGET_BSALT_HI;
        write_error  = (i_view.bl_occupancy != '0);
      end
      ADDR_OP_KEY_LO: begin
        write_target = TARGET_OP_KEY_LO;
      end
      ADDR_OP_KEY_HI: begin
        write_target = TARGET_OP_KEY_HI;
      end
      ADDR_OP_ARG: begin
        write_target = TARGET_OP_ARG;
        write_error  = wdata[DATA_W-1];
      end
      ADDR_OP_CMD: begin
        write_target = TARGET_OP_CMD;
        write_error  = i_view.op_busy || (wdata[2:0] == OP_NONE) || (wdata[2:0] == OP_RESERVED);
      end
      ADDR_OP_BITMAP0, ADDR_OP_BITMAP1, ADDR_OP_BITMAP2, ADDR_OP_BITMAP3: begin
        write_target = TARGET_OP_BITMAP;
      end
      default: begin
        write_error = 1'b1;
      end
    endcase

    if (write_strb != STRB_FULL) begin
      write_error = 1'b1;
    end
  end

  assign write_ok = write_take && !write_error;

  // the s8 store flag settles late in the cycle, so it is kept out of the write strobe and only
  // turns the response into an error. shm_cfg gates the blacklist salt enables with it
  assign salt_target = (write_target == TARGET_BSALT_LO) || (write_target == TARGET_BSALT_HI);
  assign response_error = write_error || (i_bl_store && salt_target);

  assign o_write_ok = write_ok;
  assign o_write_target = write_target;
  assign o_write_word = write_addr[3:2];
  assign o_wdata = wdata;

  // read decode
  assign shadow_mode = DATA_W'({
    i_view.shadow.action, i_view.shadow.field, i_view.shadow.v6_fold128, i_view.shadow.v4_prefix24
  });
  assign active_mode = DATA_W'({
    i_view.active.action, i_view.active.field, i_view.active.v6_fold128, i_view.active.v4_prefix24
  });
  assign res_bitmap = RES_BITMAP_W'(i_view.op_res.bitmap);

  always_comb begin
    read_value = '0;
    read_error = 1'b0;

    case (read_addr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_STATUS:
      read_value = DATA_W'({
        i_view.bank, i_view.op_busy, i_view.wsalt_pending, i_view.commit_pending, i_view.init_done
      });
      ADDR_STICKY: read_value = DATA_W'(i_view.sticky);
      ADDR_CTRL: read_value = '0;
      ADDR_MODE: read_value = shadow_mode;
      ADDR_WINDOW_MS: read_value = DATA_W'(i_view.shadow.window_ms);
      ADDR_THRESHOLD: read_value = DATA_W'(i_view.shadow.threshold);
      ADDR_BLOCK_MS: read_value = i_view.shadow.block_ms;
      ADDR_SCAN_INTERVAL: read_value = DATA_W'(i_view.shadow.scan_interval);
      ADDR_ACTIVE_MODE: read_value = active_mode;
      ADDR_ACTIVE_WINDOW_MS: read_value = DATA_W'(i_view.active.window_ms);
      ADDR_ACTIVE_THRESHOLD: read_value = DATA_W'(i_view.active.threshold);
      ADDR_ACTIVE_BLOCK_MS: read_value = i_view.active.block_ms;
      ADDR_ACTIVE_SCAN_INTERVAL: read_value = DATA_W'(i_view.active.scan_interval);
      ADDR_WSALT_LO: read_value = i_view.wsalt[0*DATA_W+:DATA_W];
      ADDR_WSALT_HI: read_value = i_view.wsalt[1*DATA_W+:DATA_W];
      ADDR_BSALT_LO: read_value = i_view.bsalt[0*DATA_W+:DATA_W];
      ADDR_BSALT_HI: read_value = i_view.bsalt[1*DATA_W+:DATA_W];
      ADDR_BSALT_GEN: read_value = DATA_W'(i_view.bsalt_gen);
      ADDR_OP_KEY_LO: read_value = i_view.op_key[0*DATA_W+:DATA_W];
      ADDR_OP_KEY_HI: read_value = i_view.op_key[1*DATA_W+:DATA_W];
      ADDR_OP_ARG: read_value = i_view.op_arg;
      ADDR_OP_CMD: read_value = DATA_W'(i_view.op);
      ADDR_OP_BITMAP0: read_value = i_view.op_bitmap[0];
      ADDR_OP_BITMAP1: read_value = i_view.op_bitmap[1];
      ADDR_OP_BITMAP2: read_value = i_view.op_bitmap[2];
      ADDR_OP_BITMAP3: read_value = i_view.op_bitmap[3];
      ADDR_OP_STATUS: begin
        read_value[0] = i_view.op_busy;
        read_value[1] = i_view.op_done;
        read_value[6:4] = i_view.op_res.result;
        read_value[9:8] = i_view.op_res.way;
        read_value[31:16] = i_view.op_res.set;
      end
      ADDR_OP_RES_EXPIRY: read_value = i_view.op_res.expiry;
      ADDR_OP_RES_SLOT: begin
        read_value[7:0] = 8'(i_view.op_res.count);
        read_value[8] = i_view.op_res.reported;
        read_value[23:16] = i_view.op_res.stamp;
      end
      ADDR_OP_RES_BITMAP0: read_value = res_bitmap[0*DATA_W+:DATA_W];
      ADDR_OP_RES_BITMAP1: read_value = res_bitmap[1*DATA_W+:DATA_W];
      ADDR_OP_RES_BITMAP2: read_value = res_bitmap[2*DATA_W+:DATA_W];
      ADDR_OP_RES_BITMAP3: read_value = res_bitmap[3*DATA_W+:DATA_W];
      ADDR_CNT_HEADERS: read_value = i_view.counter[COUNTER_HEADERS];
      ADDR_CNT_PASS: read_value = i_view.counter[COUNTER_PASS];
      ADDR_CNT_MARK: read_value = i_view.counter[COUNTER_MARK];
      ADDR_CNT_DROP: read_value = i_view.counter[COUNTER_DROP];
      ADDR_CNT_MIRROR: read_value = i_view.counter[COUNTER_MIRROR];
      ADDR_CNT_INSERT: read_value = i_view.counter[COUNTER_INSERT];
      ADDR_CNT_RELEASE: read_value = i_view.counter[COUNTER_RELEASE];
      ADDR_CNT_OVERFLOW: read_value = i_view.counter[COUNTER_OVERFLOW];
      ADDR_CNT_EVT_LOSS: read_value = i_view.counter[COUNTER_EVT_LOSS];
      ADDR_CNT_SCAN_WAIT: read_value = i_view.counter[COUNTER_SCAN_WAIT];
      ADDR_CNT_TIME_STEP: read_value = i_view.counter[COUNTER_TIME_STEP];
      ADDR_BL_OCCUPANCY: read_value = DATA_W'(i_view.bl_occupancy);
      ADDR_MS_NOW: read_value = i_view.ms;
      ADDR_EPOCH: read_value = DATA_W'(i_view.epoch);
      default: read_error = 1'b1;
    endcase
  end

`ifndef SYNTHESIS
  a_write_has_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write_ok |-> (o_write_target != TARGET_NONE));
  a_read_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_take |-> !$isunknown(read_error));
`endif

endmodule
