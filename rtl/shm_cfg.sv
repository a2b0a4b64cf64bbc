module shm_cfg
  import shm_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // register port
    input  logic                                      i_s_axi_cfg_awvalid,
    output logic                                      o_s_axi_cfg_awready,
    input  logic      [             11:0]             i_s_axi_cfg_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored by the register map
    input  logic      [              2:0]             i_s_axi_cfg_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      i_s_axi_cfg_wvalid,
    output logic                                      o_s_axi_cfg_wready,
    input  logic      [             31:0]             i_s_axi_cfg_wdata,
    input  logic      [              3:0]             i_s_axi_cfg_wstrb,
    output logic                                      o_s_axi_cfg_bvalid,
    input  logic                                      i_s_axi_cfg_bready,
    output logic      [              1:0]             o_s_axi_cfg_bresp,
    input  logic                                      i_s_axi_cfg_arvalid,
    output logic                                      o_s_axi_cfg_arready,
    input  logic      [             11:0]             i_s_axi_cfg_araddr,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored by the register map
    input  logic      [              2:0]             i_s_axi_cfg_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                      o_s_axi_cfg_rvalid,
    input  logic                                      i_s_axi_cfg_rready,
    output logic      [             31:0]             o_s_axi_cfg_rdata,
    output logic      [              1:0]             o_s_axi_cfg_rresp,
    // banks and salts
    output cfg_bank_t [              1:0]             o_bank_cfg,
    output logic                                      o_bank,
    input  logic      [              1:0]             i_bank_inflight,
    input  logic                                      i_ms_tick,
    output logic                                      o_mode_flip,
    input  logic                                      i_window_end,
    output logic      [              1:0][SALT_W-1:0] o_wsalt,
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
    input  logic      [              2:0]             i_evt_lost,
    input  logic                                      i_scan_wait,
    input  logic                                      i_time_step,
    input  logic                                      i_overdue,
    input  logic      [             12:0]             i_bl_occupancy,
    input  logic      [      MS_BITS-1:0]             i_ms,
    input  logic      [             15:0]             i_epoch
);

  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int BITMAP_WORDS = 4;
  localparam int RES_BITMAP_W = BITMAP_WORDS * DATA_W;
  localparam int ADD_W = $clog2(RECS_PER_ITEM + 1);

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
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [3:0] STRB_FULL = 4'hF;
  localparam logic [1:0] FIELD_RESERVED = 2'd3;
  localparam logic [2:0] OP_RESERVED = 3'd7;
  localparam logic [DATA_W-1:0] WINDOW_LOW = DATA_W'(WINDOW_MS_MIN);
  localparam logic [DATA_W-1:0] WINDOW_HIGH = DATA_W'(WINDOW_MS_MAX);
  localparam logic [DATA_W-1:0] THRESHOLD_HIGH = DATA_W'(BM_BITS);
  localparam logic [DATA_W-1:0] SCAN_LOW = DATA_W'(SCAN_INTERVAL_MIN);
  localparam logic [DATA_W-1:0] SCAN_HIGH = DATA_W'(SCAN_INTERVAL_MAX);

  localparam cfg_bank_t BANK_RESET = '{
      v4_prefix24: 1'b0,
      v6_fold128: 1'b0,
      field: FIELD_ADDR,
      action: ACT_MARK,
      window_ms: 16'd1000,
      threshold: 8'(THRESHOLD_RESET),
      block_ms: 32'd60000,
      scan_interval: 12'd64
  };

  // write targets
  typedef enum logic [4:0] {
    TARGET_NONE,
    TARGET_STICKY,
    TARGET_CTRL,
    TARGET_MODE,
    TARGET_WINDOW_MS,
    TARGET_THRESHOLD,
    TARGET_BLOCK_MS,
    TARGET_SCAN_INTERVAL,
    TARGET_WSALT_LO,
    TARGET_WSALT_HI,
    TARGET_BSALT_LO,
    TARGET_BSALT_HI,
    TARGET_OP_KEY_LO,
    TARGET_OP_KEY_HI,
    TARGET_OP_ARG,
    TARGET_OP_CMD,
    TARGET_OP_BITMAP
  } write_target_e;

  // event counters
  typedef enum logic [3:0] {
    COUNTER_HEADERS,
    COUNTER_PASS,
    COUNTER_MARK,
    COUNTER_DROP,
    COUNTER_MIRROR,
    COUNTER_INSERT,
    COUNTER_RELEASE,
    COUNTER_OVERFLOW,
    COUNTER_EVT_LOSS,
    COUNTER_SCAN_WAIT,
    COUNTER_TIME_STEP
  } counter_e;

  localparam int COUNTERS = int'(COUNTER_TIME_STEP) + 1;
  localparam int STICKY_W = 3;
  localparam int STICKY_EVT_LOST = 0;
  localparam int STICKY_OVERDUE = 1;
  localparam int STICKY_TIME_STEP = 2;

  // axi handshakes
  logic                                         write_take;
  logic                                         read_take;
  logic                                         bvalid_r;
  logic                                         bvalid_nxt;
  logic          [             1:0]             bresp_r;
  logic                                         rvalid_r;
  logic                                         rvalid_nxt;
  logic          [             1:0]             rresp_r;
  logic          [      DATA_W-1:0]             rdata_r;

  // write decode
  write_target_e                                write_target;
  logic                                         write_error;
  logic                                         write_ok;
  logic          [      DATA_W-1:0]             wdata;

  // read decode
  logic          [      DATA_W-1:0]             read_value;
  logic                                         read_error;

  // configuration
  cfg_bank_t                                    shadow_r;
  cfg_bank_t                                    shadow_nxt;
  cfg_bank_t                                    staging_r;
  cfg_bank_t     [             1:0]             bank_cfg_r;
  cfg_bank_t                                    active;
  logic          [      DATA_W-1:0]             shadow_mode;
  logic          [      DATA_W-1:0]             active_mode;
  logic                                         bank_r;
  logic                                         commit_pending_r;
  logic                                         commit_pending_nxt;
  logic                                         commit_write;
  logic                                         commit_mode_change;
  logic                                         commit_apply;

  // salts
  logic          [      DATA_W-1:0]             wsalt_lo_r;
  logic          [      DATA_W-1:0]             wsalt_hi_r;
  logic          [      SALT_W-1:0]             wsalt_stage_r;
  logic          [             1:0][SALT_W-1:0] wsalt_r;
  logic                                         wsalt_sel_r;
  logic                                         wsalt_pending_r;
  logic                                         wsalt_pending_nxt;
  logic                                         wsalt_write;
  logic                                         wsalt_apply;
  logic          [      DATA_W-1:0]             bsalt_lo_r;
  logic          [      DATA_W-1:0]             bsalt_hi_r;
  logic          [ BSALT_GEN_W-1:0]             bsalt_gen_r;
  logic                                         bsalt_write;

  // software ops
  logic          [      DATA_W-1:0]             op_key_lo_r;
  logic          [      DATA_W-1:0]             op_key_hi_r;
  logic          [      DATA_W-1:0]             op_arg_r;
  logic          [BITMAP_WORDS-1:0][DATA_W-1:0] op_bitmap_r;
  sw_cmd_t                                      sw_cmd_r;
  logic                                         op_write;
  logic                                         op_busy_r;
  logic                                         op_busy_nxt;
  logic                                         op_pending_r;
  logic                                         op_pending_nxt;
  logic                                         op_done_r;
  logic                                         op_done_nxt;
  sw_resp_t                                     op_res_r;
  logic          [RES_BITMAP_W-1:0]             res_bitmap;

  // counters and flags
  logic          [    COUNTERS-1:0][DATA_W-1:0] counter_r;
  logic          [    COUNTERS-1:0][ ADD_W-1:0] counter_add;
  logic          [    STICKY_W-1:0]             sticky_r;
  logic          [    STICKY_W-1:0]             sticky_nxt;
  logic          [    STICKY_W-1:0]             sticky_set;
  logic          [    STICKY_W-1:0]             sticky_clear;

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
        write_error  = wdata[0] && commit_pending_r;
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
        write_error  = (i_bl_occupancy != '0);
      end
      ADDR_BSALT_HI: begin
        write_target = TARGET_BSALT_HI;
        write_error  = (i_bl_occupancy != '0);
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
        write_error  = op_busy_r || (wdata[2:0] == OP_NONE) || (wdata[2:0] == OP_RESERVED);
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
  assign active = bank_cfg_r[bank_r];
  assign commit_write = write_ok && (write_target == TARGET_CTRL) && wdata[0];
  assign commit_mode_change = (staging_r.v4_prefix24 != active.v4_prefix24) ||
      (staging_r.v6_fold128 != active.v6_fold128) || (staging_r.field != active.field);

  // a key or field change must also wait for a tick, so the new window starts on it
  assign commit_apply = commit_pending_r && !i_bank_inflight[!bank_r] &&
      (!commit_mode_change || i_ms_tick);
  assign commit_pending_nxt = (commit_pending_r && !commit_apply) || commit_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_pending_r <= 1'b0;
      bank_r <= 1'b0;
    end else begin
      commit_pending_r <= commit_pending_nxt;
      bank_r <= bank_r ^ commit_apply;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staging_r <= BANK_RESET;
    end else if (commit_write) begin
      staging_r <= shadow_r;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_cfg_r[b] <= BANK_RESET;
      end else if (commit_apply && (bank_r != 1'(b))) begin
        bank_cfg_r[b] <= staging_r;
      end
    end
  end

  assign o_bank_cfg = bank_cfg_r;
  assign o_bank = bank_r;
  assign o_mode_flip = commit_apply && commit_mode_change;

  // window salt
  assign wsalt_write = write_ok && (write_target == TARGET_CTRL) && wdata[1];
  assign wsalt_apply = wsalt_pending_r && i_window_end;
  assign wsalt_pending_nxt = (wsalt_pending_r && !i_window_end) || wsalt_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsalt_pending_r <= 1'b0;
      wsalt_sel_r <= 1'b0;
    end else begin
      wsalt_pending_r <= wsalt_pending_nxt;
      wsalt_sel_r <= wsalt_sel_r ^ wsalt_apply;
    end
  end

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

  // a stage written in a window-end cycle is kept for the next end, after the older stage is applied
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsalt_stage_r <= '0;
    end else if (wsalt_write) begin
      wsalt_stage_r <= {wsalt_hi_r, wsalt_lo_r};
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_wsalt
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wsalt_r[s] <= '0;
      end else if (wsalt_apply && (wsalt_sel_r != 1'(s))) begin
        wsalt_r[s] <= wsalt_stage_r;
      end
    end
  end

  assign o_wsalt = wsalt_r;
  assign o_wsalt_sel = wsalt_sel_r;

  // blacklist salt
  assign bsalt_write = write_ok &&
      ((write_target == TARGET_BSALT_LO) || (write_target == TARGET_BSALT_HI));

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
        op_bitmap_r[i_s_axi_cfg_awaddr[3:2]] <= wdata;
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
  assign res_bitmap = RES_BITMAP_W'(op_res_r.bitmap);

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

  // read mux
  assign shadow_mode = DATA_W'({
    shadow_r.action, shadow_r.field, shadow_r.v6_fold128, shadow_r.v4_prefix24
  });
  assign active_mode = DATA_W'({
    active.action, active.field, active.v6_fold128, active.v4_prefix24
  });

  always_comb begin
    read_value = '0;
    read_error = 1'b0;

    case (i_s_axi_cfg_araddr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_STATUS:
      read_value = DATA_W'({bank_r, op_busy_r, wsalt_pending_r, commit_pending_r, i_init_done});
      ADDR_STICKY: read_value = DATA_W'(sticky_r);
      ADDR_CTRL: read_value = '0;
      ADDR_MODE: read_value = shadow_mode;
      ADDR_WINDOW_MS: read_value = DATA_W'(shadow_r.window_ms);
      ADDR_THRESHOLD: read_value = DATA_W'(shadow_r.threshold);
      ADDR_BLOCK_MS: read_value = shadow_r.block_ms;
      ADDR_SCAN_INTERVAL: read_value = DATA_W'(shadow_r.scan_interval);
      ADDR_ACTIVE_MODE: read_value = active_mode;
      ADDR_ACTIVE_WINDOW_MS: read_value = DATA_W'(active.window_ms);
      ADDR_ACTIVE_THRESHOLD: read_value = DATA_W'(active.threshold);
      ADDR_ACTIVE_BLOCK_MS: read_value = active.block_ms;
      ADDR_ACTIVE_SCAN_INTERVAL: read_value = DATA_W'(active.scan_interval);
      ADDR_WSALT_LO: read_value = wsalt_lo_r;
      ADDR_WSALT_HI: read_value = wsalt_hi_r;
      ADDR_BSALT_LO: read_value = bsalt_lo_r;
      ADDR_BSALT_HI: read_value = bsalt_hi_r;
      ADDR_BSALT_GEN: read_value = DATA_W'(bsalt_gen_r);
      ADDR_OP_KEY_LO: read_value = op_key_lo_r;
      ADDR_OP_KEY_HI: read_value = op_key_hi_r;
      ADDR_OP_ARG: read_value = op_arg_r;
      ADDR_OP_CMD: read_value = DATA_W'(sw_cmd_r.op);
      ADDR_OP_BITMAP0: read_value = op_bitmap_r[0];
      ADDR_OP_BITMAP1: read_value = op_bitmap_r[1];
      ADDR_OP_BITMAP2: read_value = op_bitmap_r[2];
      ADDR_OP_BITMAP3: read_value = op_bitmap_r[3];
      ADDR_OP_STATUS: begin
        read_value[0] = op_busy_r;
        read_value[1] = op_done_r;
        read_value[6:4] = op_res_r.result;
        read_value[9:8] = op_res_r.way;
        read_value[31:16] = op_res_r.set;
      end
      ADDR_OP_RES_EXPIRY: read_value = op_res_r.expiry;
      ADDR_OP_RES_SLOT: begin
        read_value[7:0] = 8'(op_res_r.count);
        read_value[8] = op_res_r.reported;
        read_value[23:16] = op_res_r.stamp;
      end
      ADDR_OP_RES_BITMAP0: read_value = res_bitmap[0*DATA_W+:DATA_W];
      ADDR_OP_RES_BITMAP1: read_value = res_bitmap[1*DATA_W+:DATA_W];
      ADDR_OP_RES_BITMAP2: read_value = res_bitmap[2*DATA_W+:DATA_W];
      ADDR_OP_RES_BITMAP3: read_value = res_bitmap[3*DATA_W+:DATA_W];
      ADDR_CNT_HEADERS: read_value = counter_r[COUNTER_HEADERS];
      ADDR_CNT_PASS: read_value = counter_r[COUNTER_PASS];
      ADDR_CNT_MARK: read_value = counter_r[COUNTER_MARK];
      ADDR_CNT_DROP: read_value = counter_r[COUNTER_DROP];
      ADDR_CNT_MIRROR: read_value = counter_r[COUNTER_MIRROR];
      ADDR_CNT_INSERT: read_value = counter_r[COUNTER_INSERT];
      ADDR_CNT_RELEASE: read_value = counter_r[COUNTER_RELEASE];
      ADDR_CNT_OVERFLOW: read_value = counter_r[COUNTER_OVERFLOW];
      ADDR_CNT_EVT_LOSS: read_value = counter_r[COUNTER_EVT_LOSS];
      ADDR_CNT_SCAN_WAIT: read_value = counter_r[COUNTER_SCAN_WAIT];
      ADDR_CNT_TIME_STEP: read_value = counter_r[COUNTER_TIME_STEP];
      ADDR_BL_OCCUPANCY: read_value = DATA_W'(i_bl_occupancy);
      ADDR_MS_NOW: read_value = i_ms;
      ADDR_EPOCH: read_value = DATA_W'(i_epoch);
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

  // banks
  for (genvar b = 0; b < 2; b++) begin : g_bank_checks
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
  a_mode_flip_on_tick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode_flip |-> i_ms_tick);
  a_flip_needs_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit_pending_r |=> $stable(o_bank));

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
  a_wsalt_at_window_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_window_end |=> $stable(
      o_wsalt_sel
  ) && $stable(
      o_wsalt
  ));
`endif

endmodule
