module shm_hash
  import shm_pkg::*;
(
  input  logic [KEY_BITS-1:0] i_key,
  input  logic [FIELD_W-1:0]  i_field,
  input  logic [SALT_W-1:0]   i_wsalt,
  input  logic [SALT_W-1:0]   i_bsalt,
  output hash_t               o_hash
);
endmodule
