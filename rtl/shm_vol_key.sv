module shm_vol_key
  import shm_vol_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // ports, protocol, middle address bits and reserved fields are not keyed
    input  desc_t                i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_direction,
    input  logic                 i_metric,
    input  logic  [V4_LEN_W-1:0] i_v4_len,
    input  logic  [V6_LEN_W-1:0] i_v6_len,
    output logic  [   KEY_W-1:0] o_key,
    output logic  [  INCR_W-1:0] o_incr,
    output logic  [   LEN_W-1:0] o_len
);

  localparam int ADDR_W = 128;
  localparam int V4_ADDR_W = 32;
  localparam int V6_ADDR_W = PREFIX_W;
  localparam int TAG_LEN_W = TAG_W - 2;

  logic [V4_ADDR_W-1:0] v4_addr;
  logic [V4_ADDR_W-1:0] v4_mask;
  logic [V6_ADDR_W-1:0] v6_addr;
  logic [V6_ADDR_W-1:0] v6_mask;
  logic [ PREFIX_W-1:0] prefix;
  logic [TAG_LEN_W-1:0] tag_len;
  logic [    TAG_W-1:0] tag;

  // keyed address
  assign v4_addr = i_direction ? i_desc.dst_addr[V4_ADDR_W-1:0] : i_desc.src_addr[V4_ADDR_W-1:0];
  assign v6_addr = i_direction ? i_desc.dst_addr[ADDR_W-1-:V6_ADDR_W] : i_desc.src_addr[ADDR_W-1-:V6_ADDR_W];

  // prefix masks keep the top L bits
  assign v4_mask = ~({V4_ADDR_W{1'b1}} >> i_v4_len);
  assign v6_mask = ~({V6_ADDR_W{1'b1}} >> i_v6_len);

  always_comb begin
    if (i_desc.ipv4) begin
      prefix  = PREFIX_W'(v4_addr & v4_mask);
      tag_len = TAG_LEN_W'(i_v4_len - 1'b1);
    end else begin
      prefix  = v6_addr & v6_mask;
      tag_len = TAG_LEN_W'(i_v6_len - 1'b1);
    end
  end

  assign tag    = {!i_desc.ipv4, i_direction, tag_len};
  assign o_key  = {tag, prefix};

  // sketch increment
  assign o_len  = i_desc.frame_len;
  assign o_incr = i_metric ? INCR_W'(i_desc.frame_len) : INCR_W'(1);

`ifndef SYNTHESIS
  always_comb begin
    assert (!i_desc.ipv4 || (o_key[PREFIX_W-1:V4_ADDR_W] == '0))
    else $error("ipv4 prefix above bit 31");
    assert ((o_key[KEY_W-1] == !i_desc.ipv4) && (o_key[KEY_W-2] == i_direction))
    else $error("key tag disagrees with family or direction");
  end
`endif

endmodule
