/* verilator lint_off PINCONNECTEMPTY */  // the outputs feed the formal harness only
bind shm_vol_top shm_vol_pol_ref u_pol_ref (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_s8          (stage[8]),
    .i_bank        (bank_cfg[stage[8].ctx.bank]),
    .i_costs       (s8_costs),
    .i_sw_cmd      (sw_cmd),
    .i_psalt_gen   (psalt_gen),
    .i_cross       (s8_cross),
    .i_row         (u_pol.u_decide.row),
    .i_write       (u_pol.s9_wr_nxt),
    .i_row_out     (u_pol.row_nxt),
    .i_outcome     (s8_outcome),
    .i_exceed      (s8_exceed),
    .i_profile     (s8_profile),
    .i_s9_estimate (s9_estimate),
    .i_s9_rec      (s9_rec),
    .i_s9_rec_valid(s9_rec_valid),
    .i_s9_sw_done  (pol_sw_done),
    .i_s9_sw_resp  (pol_sw_resp),
    .o_bucket_ok   (),
    .o_insert_ok   (),
    .o_overflow_ok (),
    .o_sw_ok       (),
    .o_scan_ok     (),
    .o_other_ok    ()
);

bind shm_vol_top shm_vol_record_chk u_record_chk (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load      (1'b0),
    .i_load_valid('0),
    .i_wr_en     (u_pol.u_ram.i_wr_en),
    .i_wr_set    (u_pol.u_ram.i_wr_addr),
    .i_wr_row    (u_pol.u_ram.i_wr_data),
    .i_rec       (s9_rec),
    .i_rec_valid (s9_rec_valid),
    .i_lost      (evt_lost),
    .i_evt_valid (o_m_axis_event_tvalid),
    .i_evt_ready (i_m_axis_event_tready),
    .i_evt_data  (o_m_axis_event_tdata),
    .o_entry_ok  (),
    .o_pair_ok   ()
);
/* verilator lint_on PINCONNECTEMPTY */
