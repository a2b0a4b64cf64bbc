module shm_evt
  import shm_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  record_t [RECS_PER_ITEM-1:0] i_rec,
  input  logic [RECS_PER_ITEM-1:0]    i_rec_valid,
  output logic                        o_m_axis_event_tvalid,
  input  logic                        i_m_axis_event_tready,
  output logic [EVENT_W-1:0]          o_m_axis_event_tdata,
  output logic [6:0]                  o_count,
  output logic [2:0]                  o_lost
);
endmodule
