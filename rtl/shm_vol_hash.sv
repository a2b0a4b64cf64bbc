module shm_vol_hash
  import shm_vol_pkg::*;
  import shm_vol_hash_pkg::*;
(
    input  logic  [ KEY_W-1:0] i_key,
    input  logic  [SALT_W-1:0] i_wsalt,
    input  logic  [SALT_W-1:0] i_psalt,
    output hash_t              o_hash
);

  localparam int REM_W = 32;
  localparam int ROT_SEL_W = $clog2(ROT_ENTRIES);
  localparam int IPV6_BIT = KEY_W - 1;

  // a shift by the full width yields zero, so rotation 0 passes the value through
  function automatic logic [KEY_W-1:0] rotate_key(logic [KEY_W-1:0] value, int amount);
    return (value << amount) | (value >> (KEY_W - amount));
  endfunction

  // rotation tables
  if (V4_ALIGN_ROT <= 0 || V4_ALIGN_ROT >= KEY_W) begin : g_align_check
    $error("V4_ALIGN_ROT out of range");
  end

  for (genvar s = 0; s < ROT_ENTRIES; s++) begin : g_rot_check
    if (POL_ROT[s] < 0 || POL_ROT[s] >= KEY_W) begin : g_pol_range
      $error("POL_ROT[%0d] out of range", s);
    end
  end

  logic [   KEY_W-1:0] aligned_key;
  logic [ROT_SEL_W-1:0] window_sel;
  logic [ROT_SEL_W-1:0] policer_sel;
  logic [   KEY_W-1:0] window_salt;
  logic [   KEY_W-1:0] policer_salt;

  // ipv4 address moved to where an ipv6 prefix starts
  assign aligned_key  = i_key[IPV6_BIT] ? i_key : rotate_key(i_key, V4_ALIGN_ROT);

  assign window_sel   = i_wsalt[ROT_SEL_W-1:0];
  assign policer_sel  = i_psalt[ROT_SEL_W-1:0];
  assign window_salt  = KEY_W'(i_wsalt);
  assign policer_salt = KEY_W'(i_psalt);

  // sketch rows
  for (genvar r = 0; r < CMS_ROWS; r++) begin : g_row
    logic [ROT_ENTRIES-1:0][KEY_W-1:0] options;
    logic [      KEY_W-1:0]            salted;
    /* verilator lint_off UNUSEDSIGNAL */  // the index takes the low bits
    logic [      REM_W-1:0]            row_rem;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int s = 0; s < ROT_ENTRIES; s++) begin
        options[s] = rotate_key(aligned_key, ROW_ROT[r][s]);
      end
    end

    assign salted = options[window_sel] ^ window_salt;

    shm_remainder #(
        .IN_W (KEY_W),
        .REM_W(REM_W),
        .POLY (POLY_ROW[r])
    ) u_row (
        .i_value    (salted),
        .o_remainder(row_rem)
    );

    assign o_hash.row_index[r] = row_rem[CMS_IDX_W-1:0];
  end

  // policer set
  logic [ROT_ENTRIES-1:0][KEY_W-1:0] policer_options;
  logic [      KEY_W-1:0]            policer_key;
  /* verilator lint_off UNUSEDSIGNAL */  // the set takes the low bits
  logic [      REM_W-1:0]            policer_rem;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int s = 0; s < ROT_ENTRIES; s++) begin
      policer_options[s] = rotate_key(aligned_key, POL_ROT[s]);
    end
  end

  assign policer_key = policer_options[policer_sel] ^ policer_salt;

  shm_remainder #(
      .IN_W (KEY_W),
      .REM_W(REM_W),
      .POLY (POLY_POL_SET)
  ) u_pol_set (
      .i_value    (policer_key),
      .o_remainder(policer_rem)
  );

  if (POL_SETS > 1) begin : g_pol_set
    assign o_hash.pol_set = policer_rem[POL_SET_W-1:0];
  end else begin : g_one_set
    assign o_hash.pol_set = '0;
  end

`ifndef SYNTHESIS
  initial begin
    for (int r = 0; r < CMS_ROWS; r++) begin
      for (int s = 0; s < ROT_ENTRIES; s++) begin
        assert (ROW_ROT[r][s] >= 0 && ROW_ROT[r][s] < KEY_W)
        else $error("ROW_ROT[%0d][%0d] out of range", r, s);
      end
    end
  end

  always_comb begin
    assert (int'(o_hash.pol_set) < POL_SETS)
    else $error("policer set %0d beyond POL_SETS", o_hash.pol_set);
  end
`endif

endmodule
