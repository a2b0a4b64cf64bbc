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

  // control of an item from s1 to s2
  typedef struct packed {
    item_kind_e             kind;
    logic                   grace;
    logic [SLOT_BITS-1:0]   slot;
    logic                   ipv4;
    logic                   inbound;
    logic                   outbound;
    logic                   spoofed;
    row_e                   row;
    service_pick_t          service;
    logic                   fin;
    logic [31:0]            seq;
    logic [31:0]            cookie_rx;
    logic                   mss_present;
    logic [MSS_ENTRIES-1:0] mss_fits;
    logic [WSCALE_W-1:0]    wscale;
    logic                   sack_ok;
    logic [15:0]            open_mss;
    sw_op_e                 op;
    logic                   sw_learned;
    logic [31:0]            sw_value;
  } s2_ctl_t;

  // addresses and ports in the orientation of an inbound header, so the source is the client
  typedef struct packed {
    logic [ADDR_W-1:0] src_addr;
    logic [ADDR_W-1:0] dst_addr;
    logic [PORT_W-1:0] src_port;
    logic [PORT_W-1:0] dst_port;
  } s2_flow_t;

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
  assign s1_outside = (i_desc.ingress_port >= PORT_W'(CLASS_PORTS)) ||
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
    assign s1_mss_fits[e] = (i_mss_table[e] <= i_desc.mss);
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

  // s2 registers
  s2_ctl_t  s2_ctl_nxt;
  s2_ctl_t  s2_ctl_r;
  s2_flow_t s2_flow_nxt;
  s2_flow_t s2_flow_r;
  logic     s2_flow_load;
  logic     s2_valid_r;

  always_comb begin
    s2_ctl_nxt       = '0;
    s2_ctl_nxt.kind  = i_kind;
    s2_ctl_nxt.grace = i_grace;
    s2_ctl_nxt.slot  = i_slot;
    s2_ctl_nxt.row   = ROW_NONE;
    if (s1_header) begin
      s2_ctl_nxt.ipv4 = i_desc.ipv4;
      s2_ctl_nxt.inbound = s1_inbound;
      s2_ctl_nxt.outbound = s1_outbound;
      s2_ctl_nxt.spoofed = s1_spoofed;
      s2_ctl_nxt.row = s1_row;
      s2_ctl_nxt.service = s1_pick;
      s2_ctl_nxt.fin = i_desc.flags[FLAG_FIN];
      s2_ctl_nxt.seq = i_desc.seq;
      s2_ctl_nxt.cookie_rx = s1_cookie_rx;
      s2_ctl_nxt.mss_present = i_desc.mss_present;
      s2_ctl_nxt.mss_fits = s1_mss_fits;
      s2_ctl_nxt.wscale      = !i_desc.wscale_present ? WSCALE_NONE :
          (i_desc.wscale > WSCALE_MAX) ? WSCALE_MAX : i_desc.wscale;
      s2_ctl_nxt.sack_ok = i_desc.sack_ok;
      s2_ctl_nxt.open_mss = i_mss_table[s1_cookie_mss_idx];
    end
    if (i_kind == ITEM_SW) begin
      s2_ctl_nxt.ipv4       = i_sw.ipv4;
      s2_ctl_nxt.op         = i_sw.op;
      s2_ctl_nxt.sw_learned = i_sw.learned;
      s2_ctl_nxt.sw_value   = i_sw.value;
    end
  end

  // a software op is oriented like an inbound header
  always_comb begin
    if (i_kind == ITEM_SW) begin
      s2_flow_nxt.src_addr = i_sw.client_addr;
      s2_flow_nxt.dst_addr = i_sw.server_addr;
      s2_flow_nxt.src_port = i_sw.client_port;
      s2_flow_nxt.dst_port = i_sw.server_port;
    end else begin
      s2_flow_nxt.src_addr = i_desc.src_addr;
      s2_flow_nxt.dst_addr = i_desc.dst_addr;
      s2_flow_nxt.src_port = i_desc.src_port;
      s2_flow_nxt.dst_port = i_desc.dst_port;
    end
  end

  // only tcp headers and software ops can be hashed, so the tuple flops of other items stay idle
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
      s2_ctl_r <= s2_ctl_nxt;
    end
    if (s2_flow_load) begin
      s2_flow_r <= s2_flow_nxt;
    end
  end

  // s2 tuple
  logic   s2_header;
  logic   s2_sw;
  logic   s2_lookup;
  tuple_t s2_tuple;

  assign s2_header = (s2_ctl_r.kind == ITEM_HDR);
  assign s2_sw = (s2_ctl_r.kind == ITEM_SW);
  assign s2_lookup = s2_sw || (s2_header && (s2_ctl_r.inbound || s2_ctl_r.outbound));

  always_comb begin
    if (s2_ctl_r.outbound) begin
      s2_tuple.client_addr = map_v4(s2_flow_r.dst_addr, s2_ctl_r.ipv4);
      s2_tuple.server_addr = map_v4(s2_flow_r.src_addr, s2_ctl_r.ipv4);
      s2_tuple.client_port = s2_flow_r.dst_port;
      s2_tuple.server_port = s2_flow_r.src_port;
    end else begin
      s2_tuple.client_addr = map_v4(s2_flow_r.src_addr, s2_ctl_r.ipv4);
      s2_tuple.server_addr = map_v4(s2_flow_r.dst_addr, s2_ctl_r.ipv4);
      s2_tuple.client_port = s2_flow_r.src_port;
      s2_tuple.server_port = s2_flow_r.dst_port;
    end
  end

  // s2 syn options, highest mss entry not above the client's mss
  options_t s2_syn_options;

  always_comb begin
    s2_syn_options.mss_idx = '0;
    for (int e = 0; e < MSS_ENTRIES; e++) begin
      if (s2_ctl_r.mss_present && s2_ctl_r.mss_fits[e]) begin
        s2_syn_options.mss_idx = MSS_IDX_W'(e);
      end
    end
    s2_syn_options.wscale  = s2_ctl_r.wscale;
    s2_syn_options.sack_ok = s2_ctl_r.sack_ok;
  end

  // s2 mac fields, the syn form or the ack form
  logic                 s2_ack_form;
  logic [         31:0] s2_isn;
  logic [          7:0] s2_option_byte;
  logic [SLOT_BITS-1:0] s2_mac_slot;

  assign s2_ack_form = (s2_ctl_r.row == ROW_IN_ACK);

  always_comb begin
    if (s2_ack_form) begin
      s2_isn = s2_ctl_r.seq - 1'b1;
      s2_option_byte = s2_ctl_r.cookie_rx[OPTIONS_HI:OPTIONS_LO];
      s2_mac_slot    = (s2_ctl_r.cookie_rx[COOKIE_PARITY] == s2_ctl_r.slot[0]) ?
          s2_ctl_r.slot : s2_ctl_r.slot - 1'b1;
    end else begin
      s2_isn         = s2_ctl_r.seq;
      s2_option_byte = s2_syn_options;
      s2_mac_slot    = s2_ctl_r.slot;
    end
  end

  // s2 message words, little-endian over the message bytes
  sip_msg_t s2_msg;

  always_comb begin
    s2_msg.m0 = byte_swap(s2_tuple.client_addr[ADDR_W-1-:64]);
    s2_msg.m1 = byte_swap(s2_tuple.client_addr[63:0]);
    s2_msg.m2 = byte_swap(s2_tuple.server_addr[ADDR_W-1-:64]);
    s2_msg.m3 = byte_swap(s2_tuple.server_addr[63:0]);
    s2_msg.m4_flow = byte_swap({s2_tuple.client_port, s2_tuple.server_port, 24'h0, FLOW_MSG_BYTES});
    s2_msg.m4_mac = byte_swap({s2_tuple.client_port, s2_tuple.server_port, s2_isn});
    s2_msg.m5_mac = byte_swap({s2_option_byte, s2_mac_slot, 16'h0, MAC_MSG_BYTES});
  end

  // s2 item info
  item_info_t s2_info;
  logic       s2_protect;

  assign s2_protect = (s2_ctl_r.service.mode == MODE_PROTECT);

  always_comb begin
    s2_info = '0;
    if (s2_header) begin
      s2_info.row = s2_ctl_r.row;
      s2_info.outbound = s2_ctl_r.outbound;
      s2_info.spoofed = s2_ctl_r.spoofed;
      s2_info.lookup = s2_lookup;
      s2_info.mac_needed  = s2_ctl_r.inbound && s2_protect &&
          ((s2_ctl_r.row == ROW_IN_SYN) || (s2_ctl_r.row == ROW_IN_ACK));
      s2_info.service = s2_ctl_r.service.index;
      s2_info.mode = (s2_ctl_r.inbound || s2_ctl_r.outbound) ? s2_ctl_r.service.mode : MODE_BYPASS;
      s2_info.learning    = (s2_ctl_r.inbound || s2_ctl_r.outbound) &&
          ((s2_ctl_r.service.mode == MODE_LEARN) || (s2_protect && s2_ctl_r.grace));
      s2_info.fin = s2_ctl_r.fin;
      s2_info.ipv4 = s2_ctl_r.ipv4;
      s2_info.seq = s2_ctl_r.seq;
      s2_info.cookie_rx = s2_ctl_r.cookie_rx;
      s2_info.syn_options = s2_syn_options;
      s2_info.adv_mss = s2_ctl_r.service.mss;
      s2_info.adv_wscale = s2_ctl_r.service.wscale;
      s2_info.open_mss = s2_ctl_r.open_mss;
    end
    if (s2_sw) begin
      s2_info.lookup     = 1'b1;
      s2_info.ipv4       = s2_ctl_r.ipv4;
      s2_info.sw_op      = s2_ctl_r.op;
      s2_info.sw_learned = s2_ctl_r.sw_learned;
      s2_info.sw_value   = s2_ctl_r.sw_value;
    end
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
    if (s2_valid_r && s2_lookup) begin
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
  valid_two_stages :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == $past(i_valid, 2));

  one_service_each_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(
      dst_first
  ) && $onehot0(
      src_first
  ) && $onehot0(
      pick_onehot
  ));

  lowest_service_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && (|pick_onehot) |-> ((pick_onehot - 1'b1) & (s1_inbound ? dst_hit : src_hit)) == '0);

  one_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot0(
      {s1_inbound, s1_outbound, s1_spoofed}
  ));

  classed_header_has_service :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && (s1_inbound || s1_outbound || s1_spoofed) |-> $onehot(
      pick_onehot
  ));

  mac_only_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_info.mac_needed |-> o_info.lookup && !o_info.outbound);

  maintenance_not_hashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && (s2_ctl_r.kind inside {ITEM_INIT, ITEM_SCAN}) |-> s2_info == '0);

  software_op_hashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_sw |-> s2_info.lookup && !s2_info.mac_needed);

  unprotected_not_hashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_header && (s2_ctl_r.row == ROW_NONE) |-> !s2_info.lookup);

  mss_index_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_header && (s2_syn_options.mss_idx != '0) |->
    s2_ctl_r.mss_fits[s2_syn_options.mss_idx] && s2_ctl_r.mss_present);
`endif

endmodule
