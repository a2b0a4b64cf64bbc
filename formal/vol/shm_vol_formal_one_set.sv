module shm_vol_formal_one_set
  import shm_vol_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_s_axis_desc_tvalid,
    input logic [   DESC_W-1:0] i_s_axis_desc_tdata,
    input logic [TIME_BITS-1:0] i_time_ns,
    input logic                 i_m_axis_verdict_tready,
    input logic                 i_m_axis_event_tready,
    input logic                 i_s_axi_cfg_awvalid,
    input logic [         11:0] i_s_axi_cfg_awaddr,
    input logic [          2:0] i_s_axi_cfg_awprot,
    input logic                 i_s_axi_cfg_wvalid,
    input logic [         31:0] i_s_axi_cfg_wdata,
    input logic [          3:0] i_s_axi_cfg_wstrb,
    input logic                 i_s_axi_cfg_bready,
    input logic                 i_s_axi_cfg_arvalid,
    input logic [         11:0] i_s_axi_cfg_araddr,
    input logic [          2:0] i_s_axi_cfg_arprot,
    input logic                 i_s_axi_cfg_rready
);

  shm_vol_formal u_formal (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_s_axis_desc_tvalid(i_s_axis_desc_tvalid),
      .i_s_axis_desc_tdata(i_s_axis_desc_tdata),
      .i_time_ns(i_time_ns),
      .i_m_axis_verdict_tready(i_m_axis_verdict_tready),
      .i_m_axis_event_tready(i_m_axis_event_tready),
      .i_s_axi_cfg_awvalid(i_s_axi_cfg_awvalid),
      .i_s_axi_cfg_awaddr(i_s_axi_cfg_awaddr),
      .i_s_axi_cfg_awprot(i_s_axi_cfg_awprot),
      .i_s_axi_cfg_wvalid(i_s_axi_cfg_wvalid),
      .i_s_axi_cfg_wdata(i_s_axi_cfg_wdata),
      .i_s_axi_cfg_wstrb(i_s_axi_cfg_wstrb),
      .i_s_axi_cfg_bready(i_s_axi_cfg_bready),
      .i_s_axi_cfg_arvalid(i_s_axi_cfg_arvalid),
      .i_s_axi_cfg_araddr(i_s_axi_cfg_araddr),
      .i_s_axi_cfg_arprot(i_s_axi_cfg_arprot),
      .i_s_axi_cfg_rready(i_s_axi_cfg_rready)
  );

  // every header and software op hashes to set 0, and scan ops still visit both sets
  assume property (@(posedge i_clk) u_formal.u_dut.hash_out.pol_set == '0);

endmodule
