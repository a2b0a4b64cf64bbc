module shm_syn_class
  import shm_syn_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_valid,
    input  item_kind_e                         i_kind,
    /* verilator lint_off UNUSEDSIGNAL */  // frame length, reserved fields and the upper flags are not classed
    input  desc_t                              i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sw_cmd_t                            i_sw,
    input  logic       [  SLOT_BITS-1:0]       i_slot,
    input  logic                               i_grace,
    input  services_t                          i_services,
    input  logic       [CLASS_PORTS-1:0]       i_port_inside,
    input  logic       [MSS_ENTRIES-1:0][15:0] i_mss_table,
    output logic                               o_valid,
    output item_info_t                         o_info,
    output sip_msg_t                           o_msg,
    output tuple_t                             o_tuple,
    output logic                               o_hash_needed,
    output logic                               o_mac_needed
);

  localparam int V4_ADDR_W = 32;
  localparam int CLASS_PORT_W = $clog2(CLASS_PORTS);
  localparam int COOKIE_PARITY = $bits(cookie_t) - 1;
  localparam int OPTIONS_LO = MAC_BITS;
  localparam int OPTIONS_HI = OPTIONS_LO + $bits(options_t) - 1;
  localparam int MSS_IDX_LO = OPTIONS_HI - MSS_IDX_W + 1;
  localparam logic [7:0] FLOW_MSG_BYTES = 8'd36;
  localparam logic [7:0] MAC_MSG_BYTES = 8'd45;
  localparam logic [ADDR_W-V4_ADDR_W-1:0] V4_MAPPED_HI = {80'h0, 16'hffff};

  if (COOKIE_PARITY != 31 || OPTIONS_HI != 30 || MSS_IDX_LO != 28) begin : g_cookie_check
    $error("cookie_t layout disagrees with the cookie fields");
  end

  // fields of one classed service, selected in s1
  typedef struct packed {
    logic [SVC_W-1:0]    index;
    mode_e               mode;
    logic [15:0]         mss;
    logic [WSCALE_W-1:0] wscale;
  } service_pick_t;

  // addresses and ports in the orientation of an inbound header, so the source is the client
  typedef struct packed {
    logic [ADDR_W-1:0] src_addr;
    logic [ADDR_W-1:0] dst_addr;
    logic [PORT_W-1:0] src_port;
    logic [PORT_W-1:0] dst_port;
  } endpoints_t;

  function automatic logic [63:0] byte_swap(logic [63:0] value);
    logic [63:0] swapped;
    for (int b = 0; b < 8; b++) begin
      swapped[8*b+:8] = value[63-8*b-:8];
    end
    return swapped;
  endfunction

  function automatic logic [ADDR_W-1:0] map_v4(logic [ADDR_W-1:0] addr, logic ipv4);
    return ipv4 ? {V4_MAPPED_HI, addr[V4_ADDR_W-1:0]} : addr;
  endfunction

  // prefix compare, the first prefix_len bits of the family's address
  function automatic logic prefix_match(logic [ADDR_W-1:0] addr, logic [ADDR_W-1:0] prefix,
                                        logic [7:0] prefix_len, logic ipv4);
    logic [V4_ADDR_W-1:0] v4_mask;
    logic [   ADDR_W-1:0] mask;
    v4_mask = ~({V4_ADDR_W{1'b1}} >> prefix_len);
    if (ipv4) begin
      mask = ADDR_W'(v4_mask);
    end else begin
      mask = ~({ADDR_W{1'b1}} >> prefix_len);
    end
    return ((addr ^ prefix) & mask) == '0;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // mode and advertised options are picked elsewhere
  function automatic logic service_match(logic [ADDR_W-1:0] addr, logic [PORT_W-1:0] port,
                                         logic ipv4, service_t service);
    return service.enable && (service.ipv4 == ipv4) &&
        prefix_match(addr, service.prefix, service.prefix_len, ipv4) && (port >= service.port_lo) &&
        (port <= service.port_hi);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // s1 port class and flags
  logic s1_header;
  logic s1_tcp;
  logic s1_outside;
  logic s1_syn;
  logic s1_ack;
  logic s1_rst;

  assign s1_header = (i_kind == ITEM_HDR);
  assign s1_tcp = s1_header && (i_desc.protocol == PROTO_TCP) && i_desc.tcp_present;
  assign s1_outside = (|(i_desc.ingress_port >> CLASS_PORT_W)) ||
      !i_port_inside[i_desc.ingress_port[CLASS_PORT_W-1:0]];
  assign s1_syn = i_desc.flags[FLAG_SYN];
  assign s1_ack = i_desc.flags[FLAG_ACK];
  assign s1_rst = i_desc.flags[FLAG_RST];

  // s1 service match both ways
  logic          [SERVICES-1:0] dst_hit;
  logic          [SERVICES-1:0] src_hit;
  logic          [SERVICES-1:0] dst_first;
  logic          [SERVICES-1:0] src_first;
  logic          [SERVICES-1:0] pick_onehot;
  logic                         s1_inbound;
  logic                         s1_outbound;
  logic                         s1_spoofed;
  service_pick_t                s1_pick;

  for (genvar s = 0; s < SERVICES; s++) begin : g_match
    assign dst_hit[s] = service_match(i_desc.dst_addr, i_desc.dst_port, i_desc.ipv4, i_services[s]);
    assign src_hit[s] = service_match(i_desc.src_addr, i_desc.src_port, i_desc.ipv4, i_services[s]);
  end

  // lowest index wins
  assign dst_first   = dst_hit & (~dst_hit + 1'b1);
  assign src_first   = src_hit & (~src_hit + 1'b1);

  assign s1_inbound  = s1_tcp && s1_outside && (|dst_hit);
  assign s1_spoofed  = s1_tcp && s1_outside && !(|dst_hit) && (|src_hit);
  assign s1_outbound = s1_tcp && !s1_outside && (|src_hit);
  assign pick_onehot = s1_inbound ? dst_first : (s1_spoofed || s1_outbound) ? src_first : '0;

  always_comb begin
    s1_pick = '0;
    for (int s = 0; s < SERVICES; s++) begin
      if (pick_onehot[s]) begin
        s1_pick.index  = SVC_W'(s);
        s1_pick.mode   = i_services[s].mode;
        s1_pick.mss    = i_services[s].mss;
        s1_pick.wscale = i_services[s].wscale;
      end
    end
  end

  // s1 options and cookie fields
  logic [           31:0] s1_cookie_rx;
  logic [MSS_ENTRIES-1:0] s1_mss_fits;
  logic [  MSS_IDX_W-1:0] s1_cookie_mss_idx;

  assign s1_cookie_rx = i_desc.ack - 1'b1;
  assign s1_cookie_mss_idx = s1_cookie_rx[OPTIONS_HI-:MSS_IDX_W];

  for (genvar e = 0; e < MSS_ENTRIES; e++) begin : g_mss
    assign s1_mss_fits[e] = s1_header && i_desc.mss_present && (i_mss_table[e] <= i_desc.mss);
  end

  // s1 row from the flags
  row_e s1_row;

  always_comb begin
    if (s1_inbound) begin
      if (s1_rst) begin
        s1_row = ROW_IN_RST;
      end else if (s1_syn && !s1_ack) begin
        s1_row = ROW_IN_SYN;
      end else if (s1_ack && !s1_syn) begin
        s1_row = ROW_IN_ACK;
      end else begin
        s1_row = ROW_IN_OTHER;
      end
    end else if (s1_outbound) begin
      if (s1_rst) begin
        s1_row = ROW_OUT_RST;
      end else if (s1_syn && s1_ack) begin
        s1_row = ROW_OUT_SYNACK;
      end else begin
        s1_row = ROW_OUT_OTHER;
      end
    end else begin
      s1_row = ROW_NONE;
    end
  end

  // s1 item info, all but the mss index of the syn options
  item_info_t                s1_info;
  logic                      s1_tracked;
  logic                      s1_protect;
  logic                      s1_mac_needed;
  logic                      s1_learning;
  logic       [WSCALE_W-1:0] s1_wscale;

  assign s1_tracked = s1_inbound || s1_outbound;
  assign s1_protect = (s1_pick.mode == MODE_PROTECT);
  assign s1_mac_needed = s1_inbound && s1_protect && (s1_row inside {ROW_IN_SYN, ROW_IN_ACK});
  assign s1_learning = s1_tracked && ((s1_pick.mode == MODE_LEARN) || (s1_protect && i_grace));

  always_comb begin
    if (!i_desc.wscale_present) begin
      s1_wscale = WSCALE_NONE;
    end else if (i_desc.wscale > WSCALE_MAX) begin
      s1_wscale = WSCALE_MAX;
    end else begin
      s1_wscale = i_desc.wscale;
    end
  end

  always_comb begin
    s1_info = '0;
    if (s1_header) begin
      s1_info.row                 = s1_row;
      s1_info.outbound            = s1_outbound;
      s1_info.spoofed             = s1_spoofed;
      s1_info.lookup              = s1_tracked;
      s1_info.mac_needed          = s1_mac_needed;
      s1_info.service             = s1_pick.index;
      s1_info.mode                = s1_tracked ? s1_pick.mode : MODE_BYPASS;
      s1_info.learning            = s1_learning;
      s1_info.fin                 = i_desc.flags[FLAG_FIN];
      s1_info.ack_bearing         = s1_ack && !s1_syn && !s1_rst;
      s1_info.ipv4                = i_desc.ipv4;
      s1_info.seq                 = i_desc.seq;
      s1_info.cookie_rx           = s1_cookie_rx;
      s1_info.syn_options.wscale  = s1_wscale;
      s1_info.syn_options.sack_ok = i_desc.sack_ok;
      s1_info.adv_mss             = s1_pick.mss;
      s1_info.adv_wscale          = s1_pick.wscale;
      s1_info.open_mss            = i_mss_table[s1_cookie_mss_idx];
    end
    if (i_kind == ITEM_SW) begin
      s1_info.lookup     = 1'b1;
      s1_info.ipv4       = i_sw.ipv4;
      s1_info.sw_op      = i_sw.op;
      s1_info.sw_learned = i_sw.learned;
      s1_info.sw_value   = i_sw.value;
    end
  end

  // s1 addresses, a software op oriented like an inbound header
  endpoints_t s1_sw_flow;
  endpoints_t s1_hdr_flow;
  endpoints_t s1_flow;

  assign s1_sw_flow = {i_sw.client_addr, i_sw.server_addr, i_sw.client_port, i_sw.server_port};
  assign s1_hdr_flow = {i_desc.src_addr, i_desc.dst_addr, i_desc.src_port, i_desc.dst_port};
  assign s1_flow = (i_kind == ITEM_SW) ? s1_sw_flow : s1_hdr_flow;

  // s2 registers
  logic                         s2_valid_r;
  item_info_t                   s2_info_r;
  logic       [  SLOT_BITS-1:0] s2_slot_r;
  logic       [MSS_ENTRIES-1:0] s2_mss_fits_r;
  endpoints_t                   s2_flow_r;
  logic                         s2_flow_load;

  // only tcp headers and software ops can be hashed, so the message flops of other items stay idle
  assign s2_flow_load = i_valid && (s1_tcp || (i_kind == ITEM_SW));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s2_info_r     <= s1_info;
      s2_mss_fits_r <= s1_mss_fits;
    end
    if (s2_flow_load) begin
      s2_flow_r <= s1_flow;
      s2_slot_r <= i_slot;
    end
  end

  // s2 tuple
  tuple_t s2_tuple;

  always_comb begin
    s2_tuple.client_addr =
        map_v4(s2_info_r.outbound ? s2_flow_r.dst_addr : s2_flow_r.src_addr, s2_info_r.ipv4);
    s2_tuple.server_addr =
        map_v4(s2_info_r.outbound ? s2_flow_r.src_addr : s2_flow_r.dst_addr, s2_info_r.ipv4);
    s2_tuple.client_port = s2_info_r.outbound ? s2_flow_r.dst_port : s2_flow_r.src_port;
    s2_tuple.server_port = s2_info_r.outbound ? s2_flow_r.src_port : s2_flow_r.dst_port;
  end

  // s2 mss index, the highest entry not above the client's mss
  logic     [MSS_IDX_W-1:0] s2_mss_idx;
  options_t                 s2_syn_options;

  always_comb begin
    s2_mss_idx = '0;
    for (int e = 0; e < MSS_ENTRIES; e++) begin
      if (s2_mss_fits_r[e]) begin
        s2_mss_idx = MSS_IDX_W'(e);
      end
    end
  end

  always_comb begin
    s2_syn_options         = s2_info_r.syn_options;
    s2_syn_options.mss_idx = s2_mss_idx;
  end

  // s2 mac fields, the syn form or the ack form
  logic [SLOT_BITS-1:0] s2_slot_prev;
  logic                 s2_parity_current;
  logic [         31:0] s2_isn;
  logic [          7:0] s2_option_byte;
  logic [SLOT_BITS-1:0] s2_mac_slot;

  assign s2_slot_prev = s2_slot_r - 1'b1;
  assign s2_parity_current = (s2_info_r.cookie_rx[COOKIE_PARITY] == s2_slot_r[0]);

  always_comb begin
    if (s2_info_r.row == ROW_IN_ACK) begin
      s2_isn         = s2_info_r.seq - 1'b1;
      s2_option_byte = s2_info_r.cookie_rx[OPTIONS_HI:OPTIONS_LO];
      s2_mac_slot    = s2_parity_current ? s2_slot_r : s2_slot_prev;
    end else begin
      s2_isn         = s2_info_r.seq;
      s2_option_byte = s2_syn_options;
      s2_mac_slot    = s2_slot_r;
    end
  end

  // s2 message words, little-endian over the message bytes
  logic     [2*PORT_W-1:0] s2_ports;
  sip_msg_t                s2_msg;

  assign s2_ports = {s2_tuple.client_port, s2_tuple.server_port};

  always_comb begin
    s2_msg.m0      = byte_swap(s2_tuple.client_addr[ADDR_W-1-:64]);
    s2_msg.m1      = byte_swap(s2_tuple.client_addr[63:0]);
    s2_msg.m2      = byte_swap(s2_tuple.server_addr[ADDR_W-1-:64]);
    s2_msg.m3      = byte_swap(s2_tuple.server_addr[63:0]);
    s2_msg.m4_flow = byte_swap({s2_ports, 24'h0, FLOW_MSG_BYTES});
    s2_msg.m4_mac  = byte_swap({s2_ports, s2_isn});
    s2_msg.m5_mac  = byte_swap({s2_option_byte, s2_mac_slot, 16'h0, MAC_MSG_BYTES});
  end

  // s2 item info
  item_info_t s2_info;

  always_comb begin
    s2_info             = s2_info_r;
    s2_info.syn_options = s2_syn_options;
  end

  // s3 registers
  logic       s3_valid_r;
  item_info_t s3_info_r;
  sip_msg_t   s3_msg_r;
  tuple_t     s3_tuple_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_info_r <= s2_info;
    end
    if (s2_valid_r && s2_info_r.lookup) begin
      s3_msg_r   <= s2_msg;
      s3_tuple_r <= s2_tuple;
    end
  end

  assign o_valid = s3_valid_r;
  assign o_info = s3_info_r;
  assign o_msg = s3_msg_r;
  assign o_tuple = s3_tuple_r;
  assign o_hash_needed = s3_valid_r && s3_info_r.lookup;
  assign o_mac_needed = s3_valid_r && s3_info_r.mac_needed;

`ifndef SYNTHESIS
  // the valid check looks back only over cycles out of reset
  logic [1:0] run_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_in_r <= '0;
    end else if (run_in_r != 2'd2) begin
      run_in_r <= run_in_r + 1'b1;
    end
  end

  valid_two_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (run_in_r == 2'd2) |-> o_valid == $past(
      i_valid, 2
  ));

  one_service_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(pick_onehot));

  lowest_service_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && (|pick_onehot) |-> ((pick_onehot - 1'b1) & (s1_inbound ? dst_hit : src_hit)) == '0);

  classed_header_has_service :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (s1_inbound || s1_outbound || s1_spoofed) == (|pick_onehot));

  mac_only_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_info.mac_needed |-> o_info.lookup && !o_info.outbound);

  maintenance_not_hashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && (i_kind inside {ITEM_INIT, ITEM_SCAN}) |-> s1_info == '0 && s1_mss_fits == '0);

  software_op_hashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && (i_kind == ITEM_SW) |-> s1_info.lookup && !s1_info.mac_needed);

  unprotected_not_hashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && s1_header && (s1_row == ROW_NONE) |-> !s1_info.lookup);

  mss_index_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && (s2_mss_idx != '0) |-> s2_mss_fits_r[s2_mss_idx]);
`endif

endmodule
