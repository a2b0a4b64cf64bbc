# bounded: 12 cycles from a warm start
[options]
mode bmc
depth 12
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D SHM_SYN_SIZE_FORMAL -D CHECK_FLOWS -D ASSUME_FORWARD -D WARM_START -D CUT_CONFIG -D CUT_FLOW -D NARROW_DATA --top shm_syn_formal fakeram7_2048x39.sv fakeram7_256x256.sv fakeregfile_128x64.sv fakeregfile_64x64.sv shm_fifo.sv shm_ram_1rw.sv shm_rf_1r1w.sv shm_ram_1r1w.sv shm_axil_slave.sv shm_time_base.sv shm_scan_sched.sv shm_sweep.sv shm_verdict_out.sv shm_evt.sv shm_bank_commit.sv shm_syn_pkg.sv shm_syn_class.sv shm_syn_sip_rounds.sv shm_syn_sip.sv shm_syn_decide.sv shm_syn_flow_commit.sv shm_syn_flow_table.sv shm_syn_flow_pipe.sv shm_syn_flow.sv shm_syn_age.sv shm_syn_cfg_regs.sv shm_syn_cfg_ctrl.sv shm_syn_cfg_count.sv shm_syn_cfg.sv shm_syn_top.sv shm_syn_shadow.sv shm_syn_formal.sv
cutpoint w:u_dut.u_flow.i_valid w:u_dut.u_flow.i_ctx w:u_dut.u_flow.i_lookup w:u_dut.u_flow.i_flow_hash w:u_dut.u_flow.i_info
cutpoint w:u_dut.u_flow.i_mac w:u_dut.u_flow.i_handshake_ms w:u_dut.u_flow.i_idle_ms w:u_dut.u_flow.i_close_ms
cutpoint w:u_dut.u_flow.u_commit.row w:u_dut.u_flow.u_commit.valid w:u_dut.u_flow.u_commit.match w:u_dut.u_flow.u_commit.live w:u_dut.u_flow.u_commit.refresh
cutpoint w:u_dut.u_flow.u_commit.u_decide.i_offset w:u_dut.u_flow.u_commit.u_decide.i_reset_value w:u_dut.u_flow.u_commit.u_decide.i_cookie_same
cutpoint w:u_dut.banks w:u_dut.active_bank w:u_dut.key w:u_dut.slot_sec w:u_dut.grace_ms w:u_dut.grace_start
cutpoint w:u_dut.clear_req w:u_dut.sw_pending w:u_dut.sw_cmd w:u_dut.scan_interval
cutpoint w:u_dut.u_age.init_count_r w:u_dut.u_age.init_done_r
prep -top shm_syn_formal

[files]
../../rtl/models/fakeram7_2048x39.sv
../../rtl/models/fakeram7_256x256.sv
../../rtl/models/fakeregfile_128x64.sv
../../rtl/models/fakeregfile_64x64.sv
../../rtl/shm_fifo.sv
../../rtl/shm_ram_1rw.sv
../../rtl/shm_rf_1r1w.sv
../../rtl/shm_ram_1r1w.sv
../../rtl/shm_axil_slave.sv
../../rtl/shm_time_base.sv
../../rtl/shm_scan_sched.sv
../../rtl/shm_sweep.sv
../../rtl/shm_verdict_out.sv
../../rtl/shm_evt.sv
../../rtl/shm_bank_commit.sv
../../rtl/shm_syn_pkg.sv
../../rtl/shm_syn_class.sv
../../rtl/shm_syn_sip_rounds.sv
../../rtl/shm_syn_sip.sv
../../rtl/shm_syn_decide.sv
../../rtl/shm_syn_flow_commit.sv
../../rtl/shm_syn_flow_table.sv
../../rtl/shm_syn_flow_pipe.sv
../../rtl/shm_syn_flow.sv
../../rtl/shm_syn_age.sv
../../rtl/shm_syn_cfg_regs.sv
../../rtl/shm_syn_cfg_ctrl.sv
../../rtl/shm_syn_cfg_count.sv
../../rtl/shm_syn_cfg.sv
../../rtl/shm_syn_top.sv
shm_syn_shadow.sv
shm_syn_formal.sv
