module shm_vol_cfg_regs
  import shm_vol_pkg::*;
(
    // write request
    input  logic                        i_write_req,
    input  logic      [ CFG_ADDR_W-1:0] i_write_addr,
    input  logic      [ CFG_DATA_W-1:0] i_write_data,
    input  logic      [ CFG_STRB_W-1:0] i_write_strb,
    output logic                        o_write_error,
    // accepted writes
    output logic                        o_write_sticky,
    output logic                        o_write_ctrl,
    output logic                        o_write_mode,
    output logic                        o_write_window_ms,
    output logic                        o_write_threshold,
    output logic                        o_write_hold_ms,
    output logic                        o_write_scan_interval,
    output logic                        o_write_detect_profile,
    output logic      [   PROFILES-1:0] o_write_rate,
    output logic      [   PROFILES-1:0] o_write_tolerance,
    output logic      [   PROFILES-1:0] o_write_action,
    output logic                        o_write_wsalt_lo,
    output logic                        o_write_wsalt_hi,
    output logic                        o_write_psalt_lo,
    output logic                        o_write_psalt_hi,
    output logic      [            2:0] o_write_op_key,
    output logic                        o_write_op_arg,
    output logic                        o_write_op_cmd,
    // read request
    input  logic      [ CFG_ADDR_W-1:0] i_read_addr,
    output logic      [ CFG_DATA_W-1:0] o_read_data,
    output logic                        o_read_error,
    // register state
    input  logic                        i_init_done,
    input  logic                        i_commit_pending,
    input  logic                        i_wsalt_pending,
    input  logic                        i_op_busy,
    input  logic                        i_op_done,
    input  logic                        i_bank,
    input  logic      [   STICKY_W-1:0] i_sticky,
    input  cfg_bank_t                   i_shadow,
    /* verilator lint_off UNUSEDSIGNAL */  // active profiles have no read address
    input  cfg_bank_t                   i_active,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [     SALT_W-1:0] i_wsalt,
    input  logic      [     SALT_W-1:0] i_psalt,
    input  logic      [PSALT_GEN_W-1:0] i_psalt_gen,
    input  logic      [      KEY_W-1:0] i_op_key,
    input  logic      [ CFG_DATA_W-1:0] i_op_arg,
    /* verilator lint_off UNUSEDSIGNAL */  // key and hold read back from their own registers
    input  sw_cmd_t                     i_op_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  pol_resp_t                   i_pol_res,
    input  cms_resp_t                   i_cms_res,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_headers,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_conform,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_exceed,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_insert,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_release,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_refuse,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_evt_loss,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_scan_wait,
    input  logic      [ CFG_DATA_W-1:0] i_cnt_time_step,
    input  logic      [  POL_OCC_W-1:0] i_occupancy,
    input  logic                        i_pol_store,
    input  logic      [    MS_BITS-1:0] i_ms,
    input  logic      [ EPOCH_BITS-1:0] i_epoch
);

  localparam int ADDR_W = CFG_ADDR_W;
  localparam int DATA_W = CFG_DATA_W;

  // register addresses
  localparam logic [ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [ADDR_W-1:0] ADDR_STICKY = 12'h008;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 12'h00C;
  localparam logic [ADDR_W-1:0] ADDR_MODE = 12'h010;
  localparam logic [ADDR_W-1:0] ADDR_WINDOW_MS = 12'h014;
  localparam logic [ADDR_W-1:0] ADDR_THRESHOLD = 12'h018;
  localparam logic [ADDR_W-1:0] ADDR_HOLD_MS = 12'h01C;
  localparam logic [ADDR_W-1:0] ADDR_SCAN_INTERVAL = 12'h020;
  localparam logic [ADDR_W-1:0] ADDR_DETECT_PROFILE = 12'h024;
  localparam logic [ADDR_W-1:0] ADDR_PROFILE_BASE = 12'h040;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_MODE = 12'h0C0;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_WINDOW_MS = 12'h0C4;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_THRESHOLD = 12'h0C8;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_HOLD_MS = 12'h0CC;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_SCAN_INTERVAL = 12'h0D0;
  localparam logic [ADDR_W-1:0] ADDR_ACTIVE_DETECT_PROFILE = 12'h0D4;
  localparam logic [ADDR_W-1:0] ADDR_WSALT_LO = 12'h0E0;
  localparam logic [ADDR_W-1:0] ADDR_WSALT_HI = 12'h0E4;
  localparam logic [ADDR_W-1:0] ADDR_PSALT_LO = 12'h0E8;
  localparam logic [ADDR_W-1:0] ADDR_PSALT_HI = 12'h0EC;
  localparam logic [ADDR_W-1:0] ADDR_PSALT_GEN = 12'h0F0;
  localparam logic [ADDR_W-1:0] ADDR_OP_KEY0 = 12'h100;
  localparam logic [ADDR_W-1:0] ADDR_OP_KEY1 = 12'h104;
  localparam logic [ADDR_W-1:0] ADDR_OP_KEY2 = 12'h108;
  localparam logic [ADDR_W-1:0] ADDR_OP_ARG = 12'h10C;
  localparam logic [ADDR_W-1:0] ADDR_OP_CMD = 12'h110;
  localparam logic [ADDR_W-1:0] ADDR_OP_STATUS = 12'h120;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_EXPIRY = 12'h124;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_TAT0 = 12'h128;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_TAT1 = 12'h12C;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_TAT2 = 12'h130;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_COUNT0 = 12'h134;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_COUNT1 = 12'h138;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_COUNT2 = 12'h13C;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_COUNT3 = 12'h140;
  localparam logic [ADDR_W-1:0] ADDR_OP_RES_ESTIMATE = 12'h144;
  localparam logic [ADDR_W-1:0] ADDR_CNT_HEADERS = 12'h200;
  localparam logic [ADDR_W-1:0] ADDR_CNT_CONFORM = 12'h204;
  localparam logic [ADDR_W-1:0] ADDR_CNT_EXCEED = 12'h208;
  localparam logic [ADDR_W-1:0] ADDR_CNT_INSERT = 12'h20C;
  localparam logic [ADDR_W-1:0] ADDR_CNT_RELEASE = 12'h210;
  localparam logic [ADDR_W-1:0] ADDR_CNT_REFUSE = 12'h214;
  localparam logic [ADDR_W-1:0] ADDR_CNT_EVT_LOSS = 12'h218;
  localparam logic [ADDR_W-1:0] ADDR_CNT_SCAN_WAIT = 12'h21C;
  localparam logic [ADDR_W-1:0] ADDR_CNT_TIME_STEP = 12'h220;
  localparam logic [ADDR_W-1:0] ADDR_POL_OCCUPANCY = 12'h224;
  localparam logic [ADDR_W-1:0] ADDR_MS_NOW = 12'h228;
  localparam logic [ADDR_W-1:0] ADDR_EPOCH = 12'h22C;

  // profile block
  localparam int PROFILE_STRIDE = 16;
  localparam logic [ADDR_W-1:0] PROFILE_SPAN = ADDR_W'(PROFILES * PROFILE_STRIDE);
  localparam logic [1:0] PROFILE_WORD_RATE = 2'd0;
  localparam logic [1:0] PROFILE_WORD_TOLERANCE = 2'd1;
  localparam logic [1:0] PROFILE_WORD_ACTION = 2'd2;

  // fixed values
  localparam logic [23:0] ID_BLOCK = 24'h56_4F4C;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd0;
  localparam logic [DATA_W-1:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};
  localparam logic [CFG_STRB_W-1:0] STRB_FULL = '1;
  localparam logic [DATA_W-1:0] V4_LEN_HIGH = DATA_W'(V4_LEN_MAX);
  localparam logic [DATA_W-1:0] V6_LEN_HIGH = DATA_W'(V6_LEN_MAX);
  localparam logic [DATA_W-1:0] WINDOW_LOW = DATA_W'(WINDOW_MS_MIN);
  localparam logic [DATA_W-1:0] WINDOW_HIGH = DATA_W'(WINDOW_MS_MAX);
  localparam logic [DATA_W-1:0] SCAN_LOW = DATA_W'(SCAN_INTERVAL_MIN);
  localparam logic [DATA_W-1:0] SCAN_HIGH = DATA_W'(SCAN_INTERVAL_MAX);
  localparam logic [DATA_W-1:0] PROFILE_COUNT = DATA_W'(PROFILES);

  typedef enum logic [4:0] {
    TARGET_NONE,
    TARGET_STICKY,
    TARGET_CTRL,
    TARGET_MODE,
    TARGET_WINDOW_MS,
    TARGET_THRESHOLD,
    TARGET_HOLD_MS,
    TARGET_SCAN_INTERVAL,
    TARGET_DETECT_PROFILE,
    TARGET_RATE,
    TARGET_TOLERANCE,
    TARGET_ACTION,
    TARGET_WSALT_LO,
    TARGET_WSALT_HI,
    TARGET_PSALT_LO,
    TARGET_PSALT_HI,
    TARGET_OP_KEY0,
    TARGET_OP_KEY1,
    TARGET_OP_KEY2,
    TARGET_OP_ARG,
    TARGET_OP_CMD
  } write_target_e;

  // write decode
  write_target_e                     write_target;
  logic                              write_error;
  logic                              write_ok;
  logic          [       DATA_W-1:0] wdata;
  logic          [       ADDR_W-1:0] write_offset;
  logic                              write_profile_hit;
  logic          [PROFILE_SEL_W-1:0] write_profile;
  logic                              threshold_high;

  // read decode
  logic          [       DATA_W-1:0] read_value;
  logic                              read_error;
  logic          [       ADDR_W-1:0] read_offset;
  logic                              read_profile_hit;
  logic          [PROFILE_SEL_W-1:0] read_profile;
  profile_t                          read_profile_cfg;
  logic          [       DATA_W-1:0] shadow_mode;
  logic          [       DATA_W-1:0] active_mode;
  logic          [       DATA_W-1:0] op_status;

  // profile address windows
  assign write_offset = i_write_addr - ADDR_PROFILE_BASE;
  assign write_profile_hit = (i_write_addr >= ADDR_PROFILE_BASE) && (write_offset < PROFILE_SPAN);
  assign write_profile = write_offset[4+:PROFILE_SEL_W];
  assign read_offset = i_read_addr - ADDR_PROFILE_BASE;
  assign read_profile_hit = (i_read_addr >= ADDR_PROFILE_BASE) && (read_offset < PROFILE_SPAN);
  assign read_profile = read_offset[4+:PROFILE_SEL_W];

  // write decode
  assign wdata = i_write_data;

  if (COUNT_W < DATA_W) begin : g_threshold_limit
    assign threshold_high = (wdata[DATA_W-1:COUNT_W] != '0);
  end else begin : g_threshold_full
    assign threshold_high = 1'b0;
  end

  always_comb begin
    write_target = TARGET_NONE;
    write_error  = 1'b0;

    case (i_write_addr)
      ADDR_STICKY: begin
        write_target = TARGET_STICKY;
      end
      ADDR_CTRL: begin
        write_target = TARGET_CTRL;
        write_error  = wdata[0] && i_commit_pending;
      end
      ADDR_MODE: begin
        write_target = TARGET_MODE;
        write_error = (DATA_W'(wdata[13:8]) == '0) || (DATA_W'(wdata[13:8]) > V4_LEN_HIGH) ||
            (DATA_W'(wdata[22:16]) == '0) || (DATA_W'(wdata[22:16]) > V6_LEN_HIGH);
      end
      ADDR_WINDOW_MS: begin
        write_target = TARGET_WINDOW_MS;
        write_error  = (wdata < WINDOW_LOW) || (wdata > WINDOW_HIGH);
      end
      ADDR_THRESHOLD: begin
        write_target = TARGET_THRESHOLD;
        write_error  = (wdata == '0) || threshold_high;
      end
      ADDR_HOLD_MS: begin
        write_target = TARGET_HOLD_MS;
        write_error  = (wdata == '0) || wdata[DATA_W-1];
      end
      ADDR_SCAN_INTERVAL: begin
        write_target = TARGET_SCAN_INTERVAL;
        write_error  = (wdata < SCAN_LOW) || (wdata > SCAN_HIGH);
      end
      ADDR_DETECT_PROFILE: begin
        write_target = TARGET_DETECT_PROFILE;
        write_error  = DATA_W'(wdata[PROFILE_W-1:0]) >= PROFILE_COUNT;
      end
      ADDR_WSALT_LO: begin
        write_target = TARGET_WSALT_LO;
      end
      ADDR_WSALT_HI: begin
        write_target = TARGET_WSALT_HI;
      end
      ADDR_PSALT_LO: begin
        write_target = TARGET_PSALT_LO;
        write_error  = (i_occupancy != '0);
      end
      ADDR_PSALT_HI: begin
        write_target = TARGET_PSALT_HI;
        write_error  = (i_occupancy != '0);
      end
      ADDR_OP_KEY0: begin
        write_target = TARGET_OP_KEY0;
      end
      ADDR_OP_KEY1: begin
        write_target = TARGET_OP_KEY1;
      end
      ADDR_OP_KEY2: begin
        write_target = TARGET_OP_KEY2;
      end
      ADDR_OP_ARG: begin
        write_target = TARGET_OP_ARG;
        write_error  = wdata[DATA_W-1];
      end
      ADDR_OP_CMD: begin
        write_target = TARGET_OP_CMD;
        write_error = i_op_busy || (wdata[2:0] == OP_NONE) || (wdata[2:0] > OP_CMS_READ) ||
            (DATA_W'(wdata[6:4]) >= PROFILE_COUNT);
      end
      default: begin
        write_error = 1'b1;
        if (write_profile_hit && (i_write_addr[1:0] == 2'b00)) begin
          case (write_offset[3:2])
            PROFILE_WORD_RATE: begin
              write_target = TARGET_RATE;
              write_error  = (wdata[RATE_MANT_W-1:0] == '0);
            end
            PROFILE_WORD_TOLERANCE: begin
              write_target = TARGET_TOLERANCE;
              write_error  = (wdata == '0);
            end
            PROFILE_WORD_ACTION: begin
              write_target = TARGET_ACTION;
              write_error  = (wdata[1:0] == ACT_PASS);
            end
            default: begin
            end
          endcase
        end
      end
    endcase

    if (i_write_strb != STRB_FULL) begin
      write_error = 1'b1;
    end

    // apply the s8 store last, because it settles late in the cycle
    if (i_pol_store && ((write_target == TARGET_PSALT_LO) || (write_target == TARGET_PSALT_HI))) begin
      write_error = 1'b1;
    end
  end

  assign write_ok = i_write_req && !write_error;

  // accepted writes
  always_comb begin
    o_write_rate = '0;
    o_write_tolerance = '0;
    o_write_action = '0;
    o_write_rate[write_profile] = write_ok && (write_target == TARGET_RATE);
    o_write_tolerance[write_profile] = write_ok && (write_target == TARGET_TOLERANCE);
    o_write_action[write_profile] = write_ok && (write_target == TARGET_ACTION);
  end

  assign o_write_error = write_error;
  assign o_write_sticky = write_ok && (write_target == TARGET_STICKY);
  assign o_write_ctrl = write_ok && (write_target == TARGET_CTRL);
  assign o_write_mode = write_ok && (write_target == TARGET_MODE);
  assign o_write_window_ms = write_ok && (write_target == TARGET_WINDOW_MS);
  assign o_write_threshold = write_ok && (write_target == TARGET_THRESHOLD);
  assign o_write_hold_ms = write_ok && (write_target == TARGET_HOLD_MS);
  assign o_write_scan_interval = write_ok && (write_target == TARGET_SCAN_INTERVAL);
  assign o_write_detect_profile = write_ok && (write_target == TARGET_DETECT_PROFILE);
  assign o_write_wsalt_lo = write_ok && (write_target == TARGET_WSALT_LO);
  assign o_write_wsalt_hi = write_ok && (write_target == TARGET_WSALT_HI);
  assign o_write_psalt_lo = write_ok && (write_target == TARGET_PSALT_LO);
  assign o_write_psalt_hi = write_ok && (write_target == TARGET_PSALT_HI);
  assign o_write_op_key[0] = write_ok && (write_target == TARGET_OP_KEY0);
  assign o_write_op_key[1] = write_ok && (write_target == TARGET_OP_KEY1);
  assign o_write_op_key[2] = write_ok && (write_target == TARGET_OP_KEY2);
  assign o_write_op_arg = write_ok && (write_target == TARGET_OP_ARG);
  assign o_write_op_cmd = write_ok && (write_target == TARGET_OP_CMD);

  // read fields
  assign shadow_mode = DATA_W'({
    i_shadow.v6_len, 2'b00, i_shadow.v4_len, 6'b00_0000, i_shadow.metric, i_shadow.direction
  });
  assign active_mode = DATA_W'({
    i_active.v6_len, 2'b00, i_active.v4_len, 6'b00_0000, i_active.metric, i_active.direction
  });
  assign read_profile_cfg = i_shadow.profile[read_profile];

  always_comb begin
    op_status = '0;
    op_status[0] = i_op_busy;
    op_status[1] = i_op_done;
    op_status[6:4] = i_pol_res.result;
    op_status[9:8] = i_pol_res.way;
    op_status[23:16] = i_pol_res.set;
    op_status[24] = i_pol_res.valid;
    op_status[25] = i_pol_res.is_static;
    op_status[30:28] = i_pol_res.profile;
  end

  // read decode
  always_comb begin
    read_value = '0;
    read_error = 1'b0;

    case (i_read_addr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_STATUS:
      read_value = DATA_W'({i_bank, i_op_busy, i_wsalt_pending, i_commit_pending, i_init_done});
      ADDR_STICKY: read_value = DATA_W'(i_sticky);
      ADDR_CTRL: read_value = '0;
      ADDR_MODE: read_value = shadow_mode;
      ADDR_WINDOW_MS: read_value = DATA_W'(i_shadow.window_ms);
      ADDR_THRESHOLD: read_value = DATA_W'(i_shadow.threshold);
      ADDR_HOLD_MS: read_value = DATA_W'(i_shadow.hold_ms);
      ADDR_SCAN_INTERVAL: read_value = DATA_W'(i_shadow.scan_interval);
      ADDR_DETECT_PROFILE: read_value = DATA_W'(i_shadow.detect_profile);
      ADDR_ACTIVE_MODE: read_value = active_mode;
      ADDR_ACTIVE_WINDOW_MS: read_value = DATA_W'(i_active.window_ms);
      ADDR_ACTIVE_THRESHOLD: read_value = DATA_W'(i_active.threshold);
      ADDR_ACTIVE_HOLD_MS: read_value = DATA_W'(i_active.hold_ms);
      ADDR_ACTIVE_SCAN_INTERVAL: read_value = DATA_W'(i_active.scan_interval);
      ADDR_ACTIVE_DETECT_PROFILE: read_value = DATA_W'(i_active.detect_profile);
      ADDR_WSALT_LO: read_value = i_wsalt[0*DATA_W+:DATA_W];
      ADDR_WSALT_HI: read_value = i_wsalt[1*DATA_W+:DATA_W];
      ADDR_PSALT_LO: read_value = i_psalt[0*DATA_W+:DATA_W];
      ADDR_PSALT_HI: read_value = i_psalt[1*DATA_W+:DATA_W];
      ADDR_PSALT_GEN: read_value = DATA_W'(i_psalt_gen);
      ADDR_OP_KEY0: read_value = i_op_key[0*DATA_W+:DATA_W];
      ADDR_OP_KEY1: read_value = i_op_key[1*DATA_W+:DATA_W];
      ADDR_OP_KEY2: read_value = DATA_W'(i_op_key[KEY_W-1:2*DATA_W]);
      ADDR_OP_ARG: read_value = i_op_arg;
      ADDR_OP_CMD:
      read_value = DATA_W'({i_op_cmd.is_static, 1'b0, i_op_cmd.profile, 1'b0, i_op_cmd.op});
      ADDR_OP_STATUS: read_value = op_status;
      ADDR_OP_RES_EXPIRY: read_value = DATA_W'(i_pol_res.expiry);
      ADDR_OP_RES_TAT0: read_value = i_pol_res.tat[0*DATA_W+:DATA_W];
      ADDR_OP_RES_TAT1: read_value = i_pol_res.tat[1*DATA_W+:DATA_W];
      ADDR_OP_RES_TAT2: read_value = DATA_W'(i_pol_res.tat[TAT_W-1:2*DATA_W]);
      ADDR_OP_RES_COUNT0: read_value = DATA_W'(i_cms_res.count[0]);
      ADDR_OP_RES_COUNT1: read_value = DATA_W'(i_cms_res.count[1]);
      ADDR_OP_RES_COUNT2: read_value = DATA_W'(i_cms_res.count[2]);
      ADDR_OP_RES_COUNT3: read_value = DATA_W'(i_cms_res.count[3]);
      ADDR_OP_RES_ESTIMATE: read_value = DATA_W'(i_cms_res.estimate);
      ADDR_CNT_HEADERS: read_value = i_cnt_headers;
      ADDR_CNT_CONFORM: read_value = i_cnt_conform;
      ADDR_CNT_EXCEED: read_value = i_cnt_exceed;
      ADDR_CNT_INSERT: read_value = i_cnt_insert;
      ADDR_CNT_RELEASE: read_value = i_cnt_release;
      ADDR_CNT_REFUSE: read_value = i_cnt_refuse;
      ADDR_CNT_EVT_LOSS: read_value = i_cnt_evt_loss;
      ADDR_CNT_SCAN_WAIT: read_value = i_cnt_scan_wait;
      ADDR_CNT_TIME_STEP: read_value = i_cnt_time_step;
      ADDR_POL_OCCUPANCY: read_value = DATA_W'(i_occupancy);
      ADDR_MS_NOW: read_value = DATA_W'(i_ms);
      ADDR_EPOCH: read_value = DATA_W'(i_epoch);
      default: begin
        read_error = 1'b1;
        if (read_profile_hit && (i_read_addr[1:0] == 2'b00)) begin
          read_error = 1'b0;
          case (read_offset[3:2])
            PROFILE_WORD_RATE:
            read_value = DATA_W'({read_profile_cfg.rate_exp, 4'h0, read_profile_cfg.rate_mant});
            PROFILE_WORD_TOLERANCE: read_value = DATA_W'(read_profile_cfg.tolerance_ns);
            PROFILE_WORD_ACTION: read_value = DATA_W'(read_profile_cfg.action);
            default: read_error = 1'b1;
          endcase
        end
      end
    endcase
  end

  assign o_read_data  = read_value;
  assign o_read_error = read_error;

`ifndef SYNTHESIS
  always_comb begin
    assert (!i_write_req || $onehot0(
        {
          o_write_sticky,
          o_write_ctrl,
          o_write_mode,
          o_write_window_ms,
          o_write_threshold,
          o_write_hold_ms,
          o_write_scan_interval,
          o_write_detect_profile,
          o_write_rate,
          o_write_tolerance,
          o_write_action,
          o_write_wsalt_lo,
          o_write_wsalt_hi,
          o_write_psalt_lo,
          o_write_psalt_hi,
          o_write_op_key,
          o_write_op_arg,
          o_write_op_cmd
        }
    ))
    else $error("write decoded to more than one register");
    assert (!read_error || (read_value == '0))
    else $error("refused read with nonzero data");
  end
`endif

endmodule
