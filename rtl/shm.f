rtl/shm_pkg.sv
rtl/shm_hash_pkg.sv
rtl/shm_fifo.sv
rtl/shm_ram_1rw.sv
rtl/shm_rf_1r1w.sv
rtl/shm_ram_1r1w.sv
rtl/shm_remainder.sv
rtl/shm_key.sv
rtl/shm_hash.sv
rtl/shm_bl.sv
rtl/shm_sketch.sv
rtl/shm_time_base.sv
rtl/shm_scan_sched.sv
rtl/shm_sweep.sv
rtl/shm_verdict_out.sv
rtl/shm_verdict_check.sv
rtl/shm_age.sv
rtl/shm_axil_slave.sv
rtl/shm_bank_commit.sv
rtl/shm_cfg_bus.sv
rtl/shm_cfg.sv
rtl/shm_evt.sv
rtl/shm_top.sv
