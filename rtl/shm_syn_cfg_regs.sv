module shm_syn_cfg_regs
  import shm_syn_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    // write request
    input  logic                                       i_write_req,
    input  logic      [   CFG_ADDR_W-1:0]              i_write_addr,
    input  logic      [   CFG_DATA_W-1:0]              i_write_data,
    input  logic      [   CFG_STRB_W-1:0]              i_write_strb,
    output logic                                       o_write_error,
    // accepted control writes
    output logic                                       o_write_sticky,
    output logic                                       o_write_ctrl,
    output logic                                       o_write_op_cmd,
    output logic                                       o_write_commit,
    // read request
    input  logic      [   CFG_ADDR_W-1:0]              i_read_addr,
    output logic      [   CFG_DATA_W-1:0]              o_read_data,
    output logic                                       o_read_error,
    // shadow settings and op operands
    output cfg_bank_t                                  o_shadow,
    output logic      [    TIMEOUT_W-1:0]              o_shadow_grace_ms,
    output logic      [   SLOT_SEC_W-1:0]              o_shadow_slot_sec,
    output logic      [        KEY_W-1:0]              o_shadow_key,
    output sw_cmd_t                                    o_op_next,
    // register state
    input  logic                                       i_init_done,
    input  logic                                       i_commit_pending,
    input  logic                                       i_op_busy,
    input  logic                                       i_op_done,
    input  logic                                       i_bank,
    input  logic                                       i_grace,
    input  logic                                       i_clear,
    input  logic      [     STICKY_W-1:0]              i_sticky,
    /* verilator lint_off UNUSEDSIGNAL */  // operands read back from their own registers
    input  sw_cmd_t                                    i_op_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sw_resp_t                                   i_op_resp,
    input  logic      [     COUNTERS-1:0][COUNT_W-1:0] i_counter,
    input  logic      [   REL_CAUSES-1:0][COUNT_W-1:0] i_release,
    input  logic      [DROP_COUNTERS-1:0][COUNT_W-1:0] i_drop,
    input  logic      [        OCC_W-1:0]              i_occupancy,
    input  logic      [      MS_BITS-1:0]              i_ms,
    input  logic      [    SLOT_BITS-1:0]              i_slot
);

  localparam int DATA_W = CFG_DATA_W;
  localparam int INDEX_W = 4;
  localparam int WORD_W = 2;
  localparam int WORDS = KEY_W / DATA_W;

  // register addresses
  localparam logic [CFG_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [CFG_ADDR_W-1:0] ADDR_STATUS = 12'h004;
  localparam logic [CFG_ADDR_W-1:0] ADDR_STICKY = 12'h008;
  localparam logic [CFG_ADDR_W-1:0] ADDR_CTRL = 12'h00C;
  localparam logic [CFG_ADDR_W-1:0] ADDR_HANDSHAKE_MS = 12'h010;
  localparam logic [CFG_ADDR_W-1:0] ADDR_IDLE_MS = 12'h014;
  localparam logic [CFG_ADDR_W-1:0] ADDR_CLOSE_MS = 12'h018;
  localparam logic [CFG_ADDR_W-1:0] ADDR_GRACE_MS = 12'h01C;
  localparam logic [CFG_ADDR_W-1:0] ADDR_SLOT_SEC = 12'h020;
  localparam logic [CFG_ADDR_W-1:0] ADDR_SCAN_INTERVAL = 12'h024;
  localparam logic [CFG_ADDR_W-1:0] ADDR_KEY = 12'h030;
  localparam logic [CFG_ADDR_W-1:0] ADDR_MSS_TABLE = 12'h040;
  localparam logic [CFG_ADDR_W-1:0] ADDR_PORT_CLASS = 12'h060;
  localparam logic [CFG_ADDR_W-1:0] ADDR_SVC = 12'h100;
  localparam logic [CFG_ADDR_W-1:0] ADDR_SVC_END = 12'h300;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OP_CLIENT = 12'h300;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OP_SERVER = 12'h310;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OP_PORTS = 12'h320;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OP_VALUE = 12'h324;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OP_CMD = 12'h328;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OP_STATUS = 12'h330;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OP_RES_VALUE = 12'h334;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OP_RES_EXPIRY = 12'h338;
  localparam logic [CFG_ADDR_W-1:0] ADDR_COUNTER = 12'h400;
  localparam logic [CFG_ADDR_W-1:0] ADDR_OCCUPANCY = 12'h42C;
  localparam logic [CFG_ADDR_W-1:0] ADDR_MS_NOW = 12'h430;
  localparam logic [CFG_ADDR_W-1:0] ADDR_SLOT_NOW = 12'h434;
  localparam logic [CFG_ADDR_W-1:0] ADDR_RELEASE = 12'h440;
  localparam logic [CFG_ADDR_W-1:0] ADDR_DROP = 12'h480;

  // words of a service block
  localparam logic [2:0] SVC_WORD_CTRL = 3'd0;
  localparam logic [2:0] SVC_WORD_PORTS = 3'd1;
  localparam logic [2:0] SVC_WORD_ADVERTISE = 3'd2;

  // fixed values and limits
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h5359_4E10;
  localparam logic [CFG_STRB_W-1:0] STRB_FULL = '1;
  localparam logic [DATA_W-1:0] SLOT_SEC_LOW = DATA_W'(SLOT_SEC_MIN);
  localparam logic [DATA_W-1:0] SLOT_SEC_HIGH = DATA_W'(SLOT_SEC_MAX);
  localparam logic [DATA_W-1:0] SCAN_LOW = DATA_W'(SCAN_INTERVAL_MIN);
  localparam logic [DATA_W-1:0] SCAN_HIGH = DATA_W'(SCAN_INTERVAL_MAX);
  localparam logic [7:0] PREFIX_V4_MAX = 8'd32;
  localparam logic [7:0] PREFIX_V6_MAX = 8'd128;
  localparam logic [1:0] MODE_RESERVED = 2'd3;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_STATUS,
    REG_STICKY,
    REG_CTRL,
    REG_HANDSHAKE_MS,
    REG_IDLE_MS,
    REG_CLOSE_MS,
    REG_GRACE_MS,
    REG_SLOT_SEC,
    REG_SCAN_INTERVAL,
    REG_KEY,
    REG_MSS_TABLE,
    REG_PORT_CLASS,
    REG_SVC_CTRL,
    REG_SVC_PORTS,
    REG_SVC_ADVERTISE,
    REG_SVC_PREFIX,
    REG_OP_CLIENT,
    REG_OP_SERVER,
    REG_OP_PORTS,
    REG_OP_VALUE,
    REG_OP_CMD,
    REG_OP_STATUS,
    REG_OP_RES_VALUE,
    REG_OP_RES_EXPIRY,
    REG_COUNTER,
    REG_OCCUPANCY,
    REG_MS_NOW,
    REG_SLOT_NOW,
    REG_RELEASE,
    REG_DROP
  } register_e;

  typedef struct packed {
    register_e          target;
    logic [INDEX_W-1:0] index;
    logic [WORD_W-1:0]  word;
  } address_t;

  function automatic address_t decode(logic [CFG_ADDR_W-1:0] addr);
    address_t                  result;
    /* verilator lint_off UNUSEDSIGNAL */  // only the service and word bits are decoded
    logic     [CFG_ADDR_W-1:0] svc_offset;
    /* verilator lint_on UNUSEDSIGNAL */
    logic     [CFG_ADDR_W-1:0] counter_offset;

    result = '{target: REG_NONE, index: '0, word: '0};
    svc_offset = addr - ADDR_SVC;
    counter_offset = addr - ADDR_COUNTER;

    case (addr)
      ADDR_ID: result.target = REG_ID;
      ADDR_STATUS: result.target = REG_STATUS;
      ADDR_STICKY: result.target = REG_STICKY;
      ADDR_CTRL: result.target = REG_CTRL;
      ADDR_HANDSHAKE_MS: result.target = REG_HANDSHAKE_MS;
      ADDR_IDLE_MS: result.target = REG_IDLE_MS;
      ADDR_CLOSE_MS: result.target = REG_CLOSE_MS;
      ADDR_GRACE_MS: result.target = REG_GRACE_MS;
      ADDR_SLOT_SEC: result.target = REG_SLOT_SEC;
      ADDR_SCAN_INTERVAL: result.target = REG_SCAN_INTERVAL;
      ADDR_OP_PORTS: result.target = REG_OP_PORTS;
      ADDR_OP_VALUE: result.target = REG_OP_VALUE;
      ADDR_OP_CMD: result.target = REG_OP_CMD;
      ADDR_OP_STATUS: result.target = REG_OP_STATUS;
      ADDR_OP_RES_VALUE: result.target = REG_OP_RES_VALUE;
      ADDR_OP_RES_EXPIRY: result.target = REG_OP_RES_EXPIRY;
      ADDR_OCCUPANCY: result.target = REG_OCCUPANCY;
      ADDR_MS_NOW: result.target = REG_MS_NOW;
      ADDR_SLOT_NOW: result.target = REG_SLOT_NOW;
      default: begin
        result.word  = addr[3:2];
        result.index = INDEX_W'(addr[4:2]);

        if (addr[1:0] != 2'b00) begin
          result.target = REG_NONE;
        end else if (addr[CFG_ADDR_W-1:4] == ADDR_KEY[CFG_ADDR_W-1:4]) begin
          result.target = REG_KEY;
        end else if (addr[CFG_ADDR_W-1:5] == ADDR_MSS_TABLE[CFG_ADDR_W-1:5]) begin
          result.target = REG_MSS_TABLE;
        end else if (addr[CFG_ADDR_W-1:5] == ADDR_PORT_CLASS[CFG_ADDR_W-1:5]) begin
          result.target = REG_PORT_CLASS;
        end else if (addr[CFG_ADDR_W-1:4] == ADDR_OP_CLIENT[CFG_ADDR_W-1:4]) begin
          result.target = REG_OP_CLIENT;
        end else if (addr[CFG_ADDR_W-1:4] == ADDR_OP_SERVER[CFG_ADDR_W-1:4]) begin
          result.target = REG_OP_SERVER;
        end else if ((addr >= ADDR_SVC) && (addr < ADDR_SVC_END)) begin
          result.index = svc_offset[8:5];
          if (svc_offset[4]) begin
            result.target = REG_SVC_PREFIX;
          end else begin
            case (svc_offset[4:2])
              SVC_WORD_CTRL: result.target = REG_SVC_CTRL;
              SVC_WORD_PORTS: result.target = REG_SVC_PORTS;
              SVC_WORD_ADVERTISE: result.target = REG_SVC_ADVERTISE;
              default: result.target = REG_NONE;
            endcase
          end
        end else if ((addr >= ADDR_COUNTER) && (counter_offset < CFG_ADDR_W'(4 * COUNTERS))) begin
          result.target = REG_COUNTER;
          result.index  = counter_offset[5:2];
        end else if ((addr >= ADDR_RELEASE) && (addr < ADDR_RELEASE + CFG_ADDR_W'(4 * REL_CAUSES))) begin
          result.target = REG_RELEASE;
          result.index  = addr[5:2];
        end else if ((addr >= ADDR_DROP) && (addr < ADDR_DROP + CFG_ADDR_W'(4 * DROP_COUNTERS))) begin
          result.target = REG_DROP;
          result.index  = addr[5:2];
        end
      end
    endcase

    return result;
  endfunction

  // decoded requests
  address_t                               write_address;
  address_t                               read_address;
  logic      [    DATA_W-1:0]             wdata;
  logic                                   write_error;
  logic                                   write_ok;
  logic      [           7:0]             prefix_limit;

  // shadow settings
  cfg_bank_t                              shadow_r;
  logic      [ TIMEOUT_W-1:0]             grace_ms_r;
  logic      [SLOT_SEC_W-1:0]             slot_sec_r;
  logic      [     WORDS-1:0][DATA_W-1:0] key_r;

  // op operands
  logic      [     WORDS-1:0][DATA_W-1:0] client_r;
  logic      [     WORDS-1:0][DATA_W-1:0] server_r;
  logic      [    PORT_W-1:0]             client_port_r;
  logic      [    PORT_W-1:0]             server_port_r;
  logic      [    DATA_W-1:0]             value_r;

  // read fields
  service_t                               read_service;
  logic      [    DATA_W-1:0]             op_status;
  logic      [    DATA_W-1:0]             read_value;
  logic                                   read_error;

  assign write_address = decode(i_write_addr);
  assign read_address = decode(i_read_addr);
  assign wdata = i_write_data;

  // write checks
  assign prefix_limit = wdata[3] ? PREFIX_V4_MAX : PREFIX_V6_MAX;

  always_comb begin
    write_error = 1'b0;

    case (write_address.target)
      REG_STICKY, REG_KEY, REG_MSS_TABLE, REG_PORT_CLASS, REG_SVC_PORTS, REG_SVC_PREFIX,
      REG_OP_CLIENT, REG_OP_SERVER, REG_OP_PORTS, REG_OP_VALUE: begin
        write_error = 1'b0;
      end
      REG_CTRL: begin
        write_error = wdata[0] && i_commit_pending;
      end
      REG_HANDSHAKE_MS, REG_IDLE_MS, REG_CLOSE_MS: begin
        write_error = (wdata == '0) || wdata[DATA_W-1];
      end
      REG_GRACE_MS: begin
        write_error = wdata[DATA_W-1];
      end
      REG_SLOT_SEC: begin
        write_error = (wdata < SLOT_SEC_LOW) || (wdata > SLOT_SEC_HIGH);
      end
      REG_SCAN_INTERVAL: begin
        write_error = (wdata < SCAN_LOW) || (wdata > SCAN_HIGH);
      end
      REG_SVC_CTRL: begin
        write_error = (wdata[2:1] == MODE_RESERVED) || (wdata[15:8] > prefix_limit);
      end
      REG_SVC_ADVERTISE: begin
        write_error = (wdata[16+:WSCALE_W] > WSCALE_MAX);
      end
      REG_OP_CMD: begin
        write_error = i_op_busy || (wdata[2:0] == OP_NONE) || (wdata[2:0] > OP_READ);
      end
      default: begin
        write_error = 1'b1;
      end
    endcase

    if (i_write_strb != STRB_FULL) begin
      write_error = 1'b1;
    end
  end

  assign write_ok = i_write_req && !write_error;
  assign o_write_error = write_error;
  assign o_write_sticky = write_ok && (write_address.target == REG_STICKY);
  assign o_write_ctrl = write_ok && (write_address.target == REG_CTRL);
  assign o_write_op_cmd = write_ok && (write_address.target == REG_OP_CMD);

  // the commit stage is decoded here, so that its path to the bank halves crosses no other unit
  assign o_write_commit = o_write_ctrl && wdata[0];

  // shadow settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CFG_BANK_RESET;
      grace_ms_r <= GRACE_MS_RESET;
      slot_sec_r <= SLOT_SEC_RESET;
      key_r <= '0;
    end else if (write_ok) begin
      case (write_address.target)
        REG_HANDSHAKE_MS: shadow_r.handshake_ms <= wdata[TIMEOUT_W-1:0];
        REG_IDLE_MS: shadow_r.idle_ms <= wdata[TIMEOUT_W-1:0];
        REG_CLOSE_MS: shadow_r.close_ms <= wdata[TIMEOUT_W-1:0];
        REG_GRACE_MS: grace_ms_r <= wdata[TIMEOUT_W-1:0];
        REG_SLOT_SEC: slot_sec_r <= wdata[SLOT_SEC_W-1:0];
        REG_SCAN_INTERVAL: shadow_r.scan_interval <= wdata[SCAN_INTERVAL_W-1:0];
        REG_KEY: key_r[write_address.word] <= wdata;
        REG_MSS_TABLE: shadow_r.mss_table[write_address.index[2:0]] <= wdata[15:0];
        REG_PORT_CLASS: shadow_r.port_inside[write_address.index[2:0]*DATA_W+:DATA_W] <= wdata;
        REG_SVC_CTRL: begin
          shadow_r.service[write_address.index].enable <= wdata[0];
          shadow_r.service[write_address.index].mode <= mode_e'(wdata[2:1]);
          shadow_r.service[write_address.index].ipv4 <= wdata[3];
          shadow_r.service[write_address.index].prefix_len <= wdata[15:8];
        end
        REG_SVC_PORTS: begin
          shadow_r.service[write_address.index].port_lo <= wdata[15:0];
          shadow_r.service[write_address.index].port_hi <= wdata[31:16];
        end
        REG_SVC_ADVERTISE: begin
          shadow_r.service[write_address.index].mss <= wdata[15:0];
          shadow_r.service[write_address.index].wscale <= wdata[16+:WSCALE_W];
        end
        REG_SVC_PREFIX: begin
          shadow_r.service[write_address.index].prefix[write_address.word*DATA_W+:DATA_W] <= wdata;
        end
        default: begin
        end
      endcase
    end
  end

  assign o_shadow = shadow_r;
  assign o_shadow_grace_ms = grace_ms_r;
  assign o_shadow_slot_sec = slot_sec_r;
  assign o_shadow_key = key_r;

  // op operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_r <= '0;
      server_r <= '0;
      client_port_r <= '0;
      server_port_r <= '0;
      value_r <= '0;
    end else if (write_ok) begin
      case (write_address.target)
        REG_OP_CLIENT: client_r[write_address.word] <= wdata;
        REG_OP_SERVER: server_r[write_address.word] <= wdata;
        REG_OP_PORTS: begin
          client_port_r <= wdata[15:0];
          server_port_r <= wdata[31:16];
        end
        REG_OP_VALUE:  value_r <= wdata;
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    o_op_next = '0;
    o_op_next.op = sw_op_e'(wdata[2:0]);
    o_op_next.learned = wdata[4];
    o_op_next.ipv4 = wdata[5];
    o_op_next.value = value_r;
    o_op_next.client_addr = client_r;
    o_op_next.server_addr = server_r;
    o_op_next.client_port = client_port_r;
    o_op_next.server_port = server_port_r;
  end

  // read fields
  assign read_service = shadow_r.service[read_address.index];

  always_comb begin
    op_status = '0;
    op_status[0] = i_op_busy;
    op_status[1] = i_op_done;
    op_status[6:4] = i_op_resp.result;
    op_status[9:8] = 2'(i_op_resp.subtable);
    op_status[11:10] = 2'(i_op_resp.way);
    op_status[25:16] = 10'(i_op_resp.set);
    op_status[26] = i_op_resp.entry.valid;
    op_status[27] = i_op_resp.entry.learned;
    op_status[29:28] = i_op_resp.entry.phase;
    op_status[30] = i_op_resp.entry.fin_in;
    op_status[31] = i_op_resp.entry.fin_out;
  end

  always_comb begin
    read_value = '0;
    read_error = 1'b0;

    case (read_address.target)
      REG_ID: read_value = ID_VALUE;
      REG_STATUS:
      read_value = DATA_W'({i_clear, i_grace, i_bank, i_op_busy, i_commit_pending, i_init_done});
      REG_STICKY: read_value = DATA_W'(i_sticky);
      REG_CTRL, REG_KEY: read_value = '0;
      REG_HANDSHAKE_MS: read_value = DATA_W'(shadow_r.handshake_ms);
      REG_IDLE_MS: read_value = DATA_W'(shadow_r.idle_ms);
      REG_CLOSE_MS: read_value = DATA_W'(shadow_r.close_ms);
      REG_GRACE_MS: read_value = DATA_W'(grace_ms_r);
      REG_SLOT_SEC: read_value = DATA_W'(slot_sec_r);
      REG_SCAN_INTERVAL: read_value = DATA_W'(shadow_r.scan_interval);
      REG_MSS_TABLE: read_value = DATA_W'(shadow_r.mss_table[read_address.index[2:0]]);
      REG_PORT_CLASS: read_value = shadow_r.port_inside[read_address.index[2:0]*DATA_W+:DATA_W];
      REG_SVC_CTRL:
      read_value = DATA_W'({
        read_service.prefix_len, 4'h0, read_service.ipv4, read_service.mode, read_service.enable
      });
      REG_SVC_PORTS: read_value = {read_service.port_hi, read_service.port_lo};
      REG_SVC_ADVERTISE: read_value = DATA_W'({read_service.wscale, read_service.mss});
      REG_SVC_PREFIX: read_value = read_service.prefix[read_address.word*DATA_W+:DATA_W];
      REG_OP_CLIENT: read_value = client_r[read_address.word];
      REG_OP_SERVER: read_value = server_r[read_address.word];
      REG_OP_PORTS: read_value = {server_port_r, client_port_r};
      REG_OP_VALUE: read_value = value_r;
      REG_OP_CMD: read_value = DATA_W'({i_op_cmd.ipv4, i_op_cmd.learned, 1'b0, i_op_cmd.op});
      REG_OP_STATUS: read_value = op_status;
      REG_OP_RES_VALUE: read_value = i_op_resp.entry.value;
      REG_OP_RES_EXPIRY: read_value = i_op_resp.entry.expiry;
      REG_COUNTER: read_value = DATA_W'(i_counter[read_address.index]);
      REG_OCCUPANCY: read_value = DATA_W'(i_occupancy);
      REG_MS_NOW: read_value = DATA_W'(i_ms);
      REG_SLOT_NOW: read_value = DATA_W'(i_slot);
      REG_RELEASE: read_value = DATA_W'(i_release[read_address.index]);
      REG_DROP: read_value = DATA_W'(i_drop[read_address.index]);
      default: read_error = 1'b1;
    endcase
  end

  assign o_read_data  = read_value;
  assign o_read_error = read_error;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_read_refused_zero :
  assert property (o_read_error |-> o_read_data == '0);
  a_one_control_write :
  assert property ($onehot0({o_write_sticky, o_write_ctrl, o_write_op_cmd}));
  a_op_cmd_not_busy :
  assert property (o_write_op_cmd |-> !i_op_busy);
  a_commit_not_pending :
  assert property (o_write_ctrl && wdata[0] |-> !i_commit_pending);
  a_shadow_in_range :
  assert property (shadow_r.handshake_ms != '0 && shadow_r.idle_ms != '0 &&
                   shadow_r.close_ms != '0 &&
                   slot_sec_r >= SLOT_SEC_W'(SLOT_SEC_MIN) &&
                   slot_sec_r <= SLOT_SEC_W'(SLOT_SEC_MAX) &&
                   shadow_r.scan_interval >= SCAN_INTERVAL_W'(SCAN_INTERVAL_MIN) &&
                   shadow_r.scan_interval <= SCAN_INTERVAL_W'(SCAN_INTERVAL_MAX));
`endif

endmodule
