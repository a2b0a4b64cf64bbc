module shm_key
  import shm_pkg::*;
(
  input  desc_t               i_desc,
  input  logic                i_v4_prefix24,
  input  logic                i_v6_fold128,
  input  field_mode_e         i_field,
  output logic [KEY_BITS-1:0] o_key,
  output logic [FIELD_W-1:0]  o_field,
  output logic                o_counted
);
endmodule
