module shm_cfg_bus
  import shm_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // register port
    input  logic                           i_s_axi_cfg_awvalid,
    output logic                           o_s_axi_cfg_awready,
    input  logic          [CFG_ADDR_W-1:0] i_s_axi_cfg_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored by the register map
    input  logic          [AXI_PROT_W-1:0] i_s_axi_cfg_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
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
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored by the register map
    input  logic          [AXI_PROT_W-1:0] i_s_axi_cfg_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input  cfg_view_t                      i_view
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
  localparam logic [AXI_RESP_W-1:0] RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] RESP_SLVERR = 2'b10;
  localparam logic [CFG_STRB_W-1:0] STRB_FULL = '1;
  localparam logic [1:0] FIELD_RESERVED = 2'd3;
  localparam logic [2:0] OP_RESERVED = 3'd7;
  localparam logic [DATA_W-1:0] WINDOW_LOW = DATA_W'(WINDOW_MS_MIN);
  localparam logic [DATA_W-1:0] WINDOW_HIGH = DATA_W'(WINDOW_MS_MAX);
  localparam logic [DATA_W-1:0] THRESHOLD_HIGH = DATA_W'(BM_BITS);
  localparam logic [DATA_W-1:0] SCAN_LOW = DATA_W'(SCAN_INTERVAL_MIN);
  localparam logic [DATA_W-1:0] SCAN_HIGH = DATA_W'(SCAN_INTERVAL_MAX);

  // axi handshakes
  logic                             write_take;
  logic                             read_take;
  logic                             bvalid_r;
  logic                             bvalid_nxt;
  logic          [  AXI_RESP_W-1:0] bresp_r;
  logic                             rvalid_r;
  logic                             rvalid_nxt;
  logic          [  AXI_RESP_W-1:0] rresp_r;
  logic          [      DATA_W-1:0] rdata_r;

  // write decode
  write_target_e                    write_target;
  logic                             write_error;
  logic                             write_ok;
  logic          [      DATA_W-1:0] wdata;

  // read decode
  logic          [      DATA_W-1:0] read_value;
  logic                             read_error;
  logic          [      DATA_W-1:0] shadow_mode;
  logic          [      DATA_W-1:0] active_mode;
  logic          [RES_BITMAP_W-1:0] res_bitmap;

  // axi handshakes
  assign write_take = i_rst_n && i_s_axi_cfg_awvalid && i_s_axi_cfg_wvalid && !bvalid_r;
  assign read_take  = i_rst_n && i_s_axi_cfg_arvalid && !rvalid_r;
  assign bvalid_nxt = write_take || (bvalid_r && !i_s_axi_cfg_bready);
  assign rvalid_nxt = read_take || (rvalid_r && !i_s_axi_cfg_rready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      rvalid_r <= 1'b0;
    end else begin
      bvalid_r <= bvalid_nxt;
      rvalid_r <= rvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bresp_r <= RESP_OKAY;
    end else if (write_take) begin
      bresp_r <= write_error ? RESP_SLVERR : RESP_OKAY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rresp_r <= RESP_OKAY;
      rdata_r <= '0;
    end else if (read_take) begin
      rresp_r <= read_error ? RESP_SLVERR : RESP_OKAY;
      rdata_r <= read_value;
    end
  end

  // ready and valid are gated with the reset, because the response flops clear only at the edge
  assign o_s_axi_cfg_awready = write_take;
  assign o_s_axi_cfg_wready = write_take;
  assign o_s_axi_cfg_arready = read_take;
  assign o_s_axi_cfg_bvalid = bvalid_r && i_rst_n;
  assign o_s_axi_cfg_bresp = bresp_r;
  assign o_s_axi_cfg_rvalid = rvalid_r && i_rst_n;
  assign o_s_axi_cfg_rdata = rdata_r;
  assign o_s_axi_cfg_rresp = rresp_r;

  // write decode
  assign wdata = i_s_axi_cfg_wdata;

  always_comb begin
    write_target = TARGET_NONE;
    write_error  = 1'b0;

    case (i_s_axi_cfg_awaddr)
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

    if (i_s_axi_cfg_wstrb != STRB_FULL) begin
      write_error = 1'b1;
    end
  end

  assign write_ok = write_take && !write_error;

  assign o_write_ok = write_ok;
  assign o_write_target = write_target;
  assign o_write_word = i_s_axi_cfg_awaddr[3:2];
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

    case (i_s_axi_cfg_araddr)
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
  // register port
  a_write_ready_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_cfg_awready == o_s_axi_cfg_wready);
  a_write_needs_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_cfg_awready |-> i_s_axi_cfg_awvalid && i_s_axi_cfg_wvalid);
  a_no_write_while_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_s_axi_cfg_awready && o_s_axi_cfg_bvalid));
  a_no_read_while_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_s_axi_cfg_arready && o_s_axi_cfg_rvalid));
  a_bvalid_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_cfg_awready |=> o_s_axi_cfg_bvalid);
  a_bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_cfg_bvalid && !i_s_axi_cfg_bready |=> o_s_axi_cfg_bvalid && $stable(
      o_s_axi_cfg_bresp
  ));
  a_rvalid_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_cfg_arready |=> o_s_axi_cfg_rvalid);
  a_rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_cfg_rvalid && !i_s_axi_cfg_rready |=>
    o_s_axi_cfg_rvalid && $stable(
      o_s_axi_cfg_rdata
  ) && $stable(
      o_s_axi_cfg_rresp
  ));
  a_slverr_zero_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_cfg_rvalid && (o_s_axi_cfg_rresp == RESP_SLVERR) |-> o_s_axi_cfg_rdata == '0);
`endif

endmodule
