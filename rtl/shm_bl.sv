module shm_bl
  import shm_pkg::*;
(
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  item_t                      i_s3,
  input  item_t                      i_s4,
  input  item_t                      i_s5,
  input  item_t                      i_s6,
  input  item_t                      i_s7,
  input  item_t                      i_s8,
  input  logic [31:0]                i_s8_block_ms,
  input  sw_cmd_t                    i_sw_cmd,
  input  logic [BSALT_GEN_W-1:0]     i_bsalt_gen,
  output logic                       o_s4_listed,
  output logic                       o_s8_listed,
  output logic                       o_s8_can_insert,
  input  logic                       i_s8_insert_req,
  input  logic                       i_s8_retry,
  output logic                       o_s8_insert_done,
  output record_t [RECS_PER_ITEM-1:0] o_s9_rec,
  output logic [RECS_PER_ITEM-1:0]   o_s9_rec_valid,
  output logic                       o_s9_sw_done,
  output sw_resp_t                   o_s9_sw_resp,
  output logic [12:0]                o_occupancy
);
endmodule
