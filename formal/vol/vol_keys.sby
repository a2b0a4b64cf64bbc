# unbounded from a warm start: k-induction of length 3
# smtbmc with bitwuzla, which proved it in 62 s of processor time on one loaded host, where
# yices took 170 s
[options]
mode prove
depth 3
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D SHM_VOL_SIZE_FORMAL -D CHECK_KEYS -D WARM_START -D CUT_CONFIG -D CUT_TIME -D NARROW_DATA -D ASSUME_POL_ROW --top shm_vol_formal shm_remainder.sv shm_fifo.sv shm_ram_1rw.sv shm_rf_1r1w.sv shm_ram_1r1w.sv shm_axil_slave.sv shm_bank_commit.sv shm_time_base.sv shm_scan_sched.sv shm_sweep.sv shm_verdict_out.sv shm_evt.sv shm_vol_pkg.sv shm_vol_hash_pkg.sv shm_vol_key.sv shm_vol_hash.sv shm_vol_cost.sv shm_vol_cms.sv shm_vol_pol_decide.sv shm_vol_pol.sv shm_vol_age.sv shm_vol_cfg_regs.sv shm_vol_cfg.sv shm_vol_top.sv shm_vol_shadow.sv shm_vol_formal.sv
cutpoint w:u_dut.key_out w:u_dut.incr_out w:u_dut.len_out w:u_dut.hash_out w:u_dut.s8_costs
cutpoint w:u_dut.bank_cfg w:u_dut.sw_cmd w:u_dut.sw_pending w:u_dut.psalt_gen w:u_dut.wsalt_sel w:u_dut.mode_armed
cutpoint w:u_dut.evt_count w:u_dut.pol_occupancy
cutpoint w:u_dut.u_age.ms w:u_dut.u_age.epoch w:u_dut.u_age.ms_tick w:u_dut.u_age.window_end w:u_dut.u_age.time_step w:u_dut.u_age.now_r
cutpoint w:u_dut.u_age.init_count_r w:u_dut.u_age.init_done_r
cutpoint w:u_dut.s8_cross w:u_dut.s9_estimate
cutpoint w:u_dut.u_pol.s8_row_r
prep -top shm_vol_formal

[files]
../../rtl/shm_remainder.sv
../../rtl/shm_fifo.sv
../../rtl/shm_ram_1rw.sv
../../rtl/shm_rf_1r1w.sv
../../rtl/shm_ram_1r1w.sv
../../rtl/shm_axil_slave.sv
../../rtl/shm_bank_commit.sv
../../rtl/shm_time_base.sv
../../rtl/shm_scan_sched.sv
../../rtl/shm_sweep.sv
../../rtl/shm_verdict_out.sv
../../rtl/shm_evt.sv
../../rtl/shm_vol_pkg.sv
../../rtl/shm_vol_hash_pkg.sv
../../rtl/shm_vol_key.sv
../../rtl/shm_vol_hash.sv
../../rtl/shm_vol_cost.sv
../../rtl/shm_vol_cms.sv
../../rtl/shm_vol_pol_decide.sv
../../rtl/shm_vol_pol.sv
../../rtl/shm_vol_age.sv
../../rtl/shm_vol_cfg_regs.sv
../../rtl/shm_vol_cfg.sv
../../rtl/shm_vol_top.sv
shm_vol_shadow.sv
shm_vol_formal.sv
