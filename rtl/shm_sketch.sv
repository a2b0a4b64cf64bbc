module shm_sketch
  import shm_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  item_t                      i_s5,
  input  item_t                      i_s6,
  input  item_t                      i_s7,
  input  item_t                      i_s8,
  input  logic [CNT_W-1:0]           i_s8_threshold,
  input  sw_cmd_t                    i_sw_cmd,
  input  logic                       i_s8_listed,
  input  logic                       i_s8_can_insert,
  output sk_outcome_e                o_s8_outcome,
  output logic                       o_s8_insert_req,
  output logic                       o_s8_retry,
  output logic                       o_s9_sw_done,
  output sw_resp_t                   o_s9_sw_resp
);
endmodule
