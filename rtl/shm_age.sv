module shm_age
  import shm_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic [63:0]            i_time_ns,
  input  logic                   i_hdr_accept,
  input  logic [15:0]            i_window_ms,
  input  logic [11:0]            i_scan_interval,
  input  logic                   i_mode_flip,
  input  logic                   i_sw_pending,
  input  sw_op_e                 i_sw_op,
  input  logic [6:0]             i_evt_count,
  output logic                   o_init_done,
  output logic                   o_inject,
  output item_ctx_t              o_ctx,
  output logic                   o_sw_take,
  output logic                   o_ms_tick,
  output logic                   o_window_end,
  output logic [MS_BITS-1:0]     o_ms,
  output logic [15:0]            o_epoch,
  output logic                   o_scan_wait,
  output logic                   o_time_step,
  output logic                   o_overdue
);
endmodule
