bind shm_vol_top tb_stream #(
    .LATENCY(shm_vol_pkg::VERDICT_LATENCY),
    .SEQ_W  (shm_vol_pkg::SEQ_W)
) u_stream (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_desc_valid   (i_s_axis_desc_tvalid),
    .i_desc_ready   (o_s_axis_desc_tready),
    .i_verdict_valid(o_m_axis_verdict_tvalid),
    .i_verdict_ready(i_m_axis_verdict_tready),
    .i_verdict_seq  (o_m_axis_verdict_tdata[VERDICT_W-1-:SEQ_W])
);
