module shm_top
  import shm_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,
  // descriptors
  input  logic               i_s_axis_desc_tvalid,
  output logic               o_s_axis_desc_tready,
  input  logic [DESC_W-1:0]  i_s_axis_desc_tdata,
  // time base
  input  logic [63:0]        i_time_ns,
  // verdicts
  output logic               o_m_axis_verdict_tvalid,
  input  logic               i_m_axis_verdict_tready,
  output logic [VERDICT_W-1:0] o_m_axis_verdict_tdata,
  // events
  output logic               o_m_axis_event_tvalid,
  input  logic               i_m_axis_event_tready,
  output logic [EVENT_W-1:0] o_m_axis_event_tdata,
  // registers
  input  logic               i_s_axi_cfg_awvalid,
  output logic               o_s_axi_cfg_awready,
  input  logic [11:0]        i_s_axi_cfg_awaddr,
  input  logic [2:0]         i_s_axi_cfg_awprot,
  input  logic               i_s_axi_cfg_wvalid,
  output logic               o_s_axi_cfg_wready,
  input  logic [31:0]        i_s_axi_cfg_wdata,
  input  logic [3:0]         i_s_axi_cfg_wstrb,
  output logic               o_s_axi_cfg_bvalid,
  input  logic               i_s_axi_cfg_bready,
  output logic [1:0]         o_s_axi_cfg_bresp,
  input  logic               i_s_axi_cfg_arvalid,
  output logic               o_s_axi_cfg_arready,
  input  logic [11:0]        i_s_axi_cfg_araddr,
  input  logic [2:0]         i_s_axi_cfg_arprot,
  output logic               o_s_axi_cfg_rvalid,
  input  logic               i_s_axi_cfg_rready,
  output logic [31:0]        o_s_axi_cfg_rdata,
  output logic [1:0]         o_s_axi_cfg_rresp
);
endmodule
