module shm_hash
  import shm_pkg::*;
  import shm_hash_pkg::*;
(
    input  logic  [KEY_BITS-1:0] i_key,
    input  logic  [KEY_BITS-1:0] i_other_key,
    input  logic  [ FIELD_W-1:0] i_field,
    input  logic  [  SALT_W-1:0] i_wsalt,
    input  logic  [  SALT_W-1:0] i_bsalt,
    output hash_t                o_hash
);

  localparam int REM_W = 32;
  localparam int ROT_SEL_W = $clog2(ROT_ENTRIES);
  localparam int KEY_ROT_SEL_LSB = 0;
  localparam int FIELD_ROT_SEL_LSB = ROT_SEL_W;
  localparam logic [BL_SET_W-1:0] BL_SET_MASK = BL_SET_W'(BL_SETS - 1);

  // a shift by the full width yields zero, so rotation 0 passes the value through
  function automatic logic [KEY_BITS-1:0] rotate_key(logic [KEY_BITS-1:0] value, int amount);
    return (value << amount) | (value >> (KEY_BITS - amount));
  endfunction

  function automatic logic [FIELD_W-1:0] rotate_field(logic [FIELD_W-1:0] value, int amount);
    return (value << amount) | (value >> (FIELD_W - amount));
  endfunction

  if (BM_IDX_W < ADMIT_BITS) begin : g_admit_check
    $error("admission needs at least %0d bitmap index bits", ADMIT_BITS);
  end

  // rotation tables
  for (genvar s = 0; s < ROT_ENTRIES; s++) begin : g_rot_check
    if (KEY_ROT[s] < 0 || KEY_ROT[s] >= KEY_BITS) begin : g_key_range
      $error("KEY_ROT[%0d] out of range", s);
    end
    if (FIELD_ROT[s] < 0 || FIELD_ROT[s] >= FIELD_W) begin : g_field_range
      $error("FIELD_ROT[%0d] out of range", s);
    end
  end

  logic [ROT_ENTRIES-1:0][KEY_BITS-1:0] key_options;
  logic [ROT_ENTRIES-1:0][ FIELD_W-1:0] field_options;
  logic [   KEY_BITS-1:0]               other_rotated;
  logic [  ROT_SEL_W-1:0]               window_key_sel;
  logic [  ROT_SEL_W-1:0]               blacklist_key_sel;
  logic [  ROT_SEL_W-1:0]               field_sel;
  logic [   KEY_BITS-1:0]               salted_key;
  logic [   KEY_BITS-1:0]               salted_blacklist_key;
  logic [   KEY_BITS-1:0]               salted_other_key;
  logic [    FIELD_W-1:0]               salted_field;
  /* verilator lint_off UNUSEDSIGNAL */  // indexes take the low bits of their remainders
  logic [      REM_W-1:0]               sk_set_rem;
  logic [      REM_W-1:0]               fp_rem;
  logic [      REM_W-1:0]               bit_rem;
  logic [      REM_W-1:0]               bl_set_rem;
  logic [      REM_W-1:0]               bl_other_set_rem;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ ADMIT_BITS-1:0]               admit_bits;

  // salt rotations
  always_comb begin
    for (int s = 0; s < ROT_ENTRIES; s++) begin
      key_options[s]   = rotate_key(i_key, KEY_ROT[s]);
      field_options[s] = rotate_field(i_field, FIELD_ROT[s]);
    end
  end

  assign window_key_sel       = i_wsalt[KEY_ROT_SEL_LSB+:ROT_SEL_W];
  assign field_sel            = i_wsalt[FIELD_ROT_SEL_LSB+:ROT_SEL_W];
  assign blacklist_key_sel    = i_bsalt[KEY_ROT_SEL_LSB+:ROT_SEL_W];

  assign salted_key           = key_options[window_key_sel] ^ i_wsalt;
  assign salted_field         = field_options[field_sel] ^ FIELD_W'(i_wsalt);
  assign salted_blacklist_key = key_options[blacklist_key_sel] ^ i_bsalt;

  always_comb begin
    other_rotated = '0;
    for (int s = 0; s < ROT_ENTRIES; s++) begin
      if (blacklist_key_sel == ROT_SEL_W'(s)) begin
        other_rotated = rotate_key(i_other_key, KEY_ROT[s]);
      end
    end
  end

  assign salted_other_key = other_rotated ^ i_bsalt;

  // remainders
  shm_remainder #(
      .IN_W (KEY_BITS),
      .REM_W(REM_W),
      .POLY (POLY_SK_SET)
  ) u_sk_set (
      .i_value    (salted_key),
      .o_remainder(sk_set_rem)
  );

  shm_remainder #(
      .IN_W (KEY_BITS),
      .REM_W(REM_W),
      .POLY (POLY_FP)
  ) u_fp (
      .i_value    (salted_key),
      .o_remainder(fp_rem)
  );

  shm_remainder #(
      .IN_W (FIELD_W),
      .REM_W(REM_W),
      .POLY (POLY_BM_BIT)
  ) u_bm_bit (
      .i_value    (salted_field),
      .o_remainder(bit_rem)
  );

  shm_remainder #(
      .IN_W (KEY_BITS),
      .REM_W(REM_W),
      .POLY (POLY_BL_SET)
  ) u_bl_set (
      .i_value    (salted_blacklist_key),
      .o_remainder(bl_set_rem)
  );

  shm_remainder #(
      .IN_W (KEY_BITS),
      .REM_W(REM_W),
      .POLY (POLY_BL_SET)
  ) u_bl_other_set (
      .i_value    (salted_other_key),
      .o_remainder(bl_other_set_rem)
  );

  // admission bits, keyed by the fingerprint
  assign admit_bits          = bit_rem[ADMIT_BITS-1:0] ^ fp_rem[REM_W-1-:ADMIT_BITS];

  // results
  assign o_hash.sk_set       = sk_set_rem[SK_SET_W-1:0];
  assign o_hash.fp           = fp_rem[FP_BITS-1:0];
  assign o_hash.bit_index    = bit_rem[BM_IDX_W-1:0];
  assign o_hash.admit        = (admit_bits == '0);
  assign o_hash.bl_set       = bl_set_rem[BL_SET_W-1:0] & BL_SET_MASK;
  assign o_hash.bl_other_set = bl_other_set_rem[BL_SET_W-1:0] & BL_SET_MASK;

`ifndef SYNTHESIS
  always_comb begin
    assert (int'(o_hash.bl_set) < BL_SETS)
    else $error("blacklist set %0d beyond BL_SETS", o_hash.bl_set);
  end
`endif

endmodule
