module shm_key
  import shm_pkg::*;
  import shm_hash_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // ingress, source port and reserved fields are not keyed
    input  desc_t                      i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       i_v4_prefix24,
    input  logic                       i_v6_fold128,
    input  field_mode_e                i_field,
    output logic        [KEY_BITS-1:0] o_key,
    output logic        [KEY_BITS-1:0] o_other_key,
    output logic        [ FIELD_W-1:0] o_field,
    output logic                       o_counted
);

  localparam int ADDR_W = 128;
  localparam int V4_ADDR_W = 32;
  localparam int V4_HOST_W = 8;
  localparam int V4_PREFIX_W = V4_ADDR_W - V4_HOST_W;
  localparam int TAG_W = $bits(KEY_TAG_V4_32);
  localparam int V6_PREFIX_W = 64;
  localparam int PORT_W = $bits(i_desc.dst_port);
  localparam int FOLD_W = KEY_BITS / 2;

  logic [  ADDR_W-1:0] src;
  logic [  ADDR_W-1:0] dst_addr;
  logic [  PORT_W-1:0] dst_port;
  logic [KEY_BITS-1:0] v4_key;
  logic [KEY_BITS-1:0] v4_other_key;
  logic [KEY_BITS-1:0] v6_key;
  logic [KEY_BITS-1:0] v6_other_key;
  logic [KEY_BITS-1:0] v4_key_32;
  logic [KEY_BITS-1:0] v4_key_24;
  logic [KEY_BITS-1:0] v6_key_64;
  logic [  FOLD_W-1:0] fold_upper;
  logic [  FOLD_W-1:0] fold_lower;
  logic [KEY_BITS-1:0] fold_key;
  logic                has_ports;

  assign src = i_desc.src_addr;
  assign dst_port = i_desc.dst_port;
  assign has_ports = proto_has_ports(i_desc.protocol);

  // ipv6 /128 fold
  shm_remainder #(
      .IN_W (ADDR_W),
      .REM_W(FOLD_W),
      .POLY (POLY_FOLD_UPPER)
  ) u_fold_upper (
      .i_value    (src),
      .o_remainder(fold_upper)
  );

  shm_remainder #(
      .IN_W (ADDR_W),
      .REM_W(FOLD_W),
      .POLY (POLY_FOLD_LOWER)
  ) u_fold_lower (
      .i_value    (src),
      .o_remainder(fold_lower)
  );

  assign fold_key = {fold_upper, fold_lower};

  // source keys under both prefix modes
  always_comb begin
    v4_key_32                    = '0;
    v4_key_32[KEY_BITS-1-:TAG_W] = KEY_TAG_V4_32;
    v4_key_32[V4_ADDR_W-1:0]     = src[V4_ADDR_W-1:0];
    v4_key_24                    = '0;
    v4_key_24[KEY_BITS-1-:TAG_W] = KEY_TAG_V4_24;
    v4_key_24[V4_PREFIX_W-1:0]   = src[V4_ADDR_W-1:V4_HOST_W];
  end

  assign v6_key_64    = src[ADDR_W-1-:V6_PREFIX_W];
  assign v4_key       = i_v4_prefix24 ? v4_key_24 : v4_key_32;
  assign v4_other_key = i_v4_prefix24 ? v4_key_32 : v4_key_24;
  assign v6_key       = i_v6_fold128 ? fold_key : v6_key_64;
  assign v6_other_key = i_v6_fold128 ? v6_key_64 : fold_key;

  // the other key only looks up entries stored before a key-mode change
  assign o_key        = i_desc.ipv4 ? v4_key : v6_key;
  assign o_other_key  = i_desc.ipv4 ? v4_other_key : v6_other_key;

  // counted field
  always_comb begin
    dst_addr = i_desc.dst_addr;
    if (i_desc.ipv4) begin
      dst_addr = ADDR_W'(i_desc.dst_addr[V4_ADDR_W-1:0]);
    end
  end

  // mode 3 is refused by the registers and falls back to the address here
  always_comb begin
    o_field   = {dst_addr, PORT_W'(0)};
    o_counted = 1'b1;
    if (i_field == FIELD_PORT) begin
      o_field   = FIELD_W'(dst_port);
      o_counted = has_ports;
    end else if (i_field == FIELD_PAIR) begin
      o_field   = {dst_addr, dst_port};
      o_counted = has_ports;
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert (!i_desc.ipv4 || o_key[KEY_BITS-1-:TAG_W] == KEY_TAG_V4_32 ||
            o_key[KEY_BITS-1-:TAG_W] == KEY_TAG_V4_24)
    else $error("ipv4 key without its tag");
    assert (o_counted || !has_ports)
    else $error("header with ports left uncounted");
  end
`endif

endmodule
