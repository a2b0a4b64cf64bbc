rtl/shm_remainder.sv
rtl/shm_fifo.sv
rtl/shm_ram_1rw.sv
rtl/shm_rf_1r1w.sv
rtl/shm_ram_1r1w.sv
rtl/shm_axil_slave.sv
rtl/shm_bank_commit.sv
rtl/shm_time_base.sv
rtl/shm_scan_sched.sv
rtl/shm_sweep.sv
rtl/shm_verdict_out.sv
rtl/shm_verdict_check.sv
rtl/shm_evt.sv
rtl/shm_vol_pkg.sv
rtl/shm_vol_hash_pkg.sv
rtl/shm_vol_key.sv
rtl/shm_vol_hash.sv
rtl/shm_vol_cost.sv
rtl/shm_vol_cms.sv
rtl/shm_vol_pol_decide.sv
rtl/shm_vol_pol.sv
rtl/shm_vol_age.sv
rtl/shm_vol_cfg_regs.sv
rtl/shm_vol_cfg.sv
rtl/shm_vol_top.sv
