# bounded: 16 cycles from a warm start
# smtbmc with bitwuzla, which passed in 143 s of processor time on one loaded host, where abc
# bmc3 took 301 s
[options]
mode bmc
depth 16
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D SHM_SIZE_FORMAL -D CHECK_FORWARD -D WARM_START -D NARROW_DATA --top shm_formal shm_pkg.sv shm_hash_pkg.sv shm_fifo.sv shm_ram_1rw.sv shm_rf_1r1w.sv shm_ram_1r1w.sv shm_remainder.sv shm_key.sv shm_hash.sv shm_bl.sv shm_sketch.sv shm_time_base.sv shm_scan_sched.sv shm_sweep.sv shm_verdict_out.sv shm_age.sv shm_axil_slave.sv shm_bank_commit.sv shm_cfg_bus.sv shm_cfg.sv shm_evt.sv shm_top.sv shm_shadow.sv shm_formal.sv
cutpoint w:u_dut.hash_out w:u_dut.key_out w:u_dut.other_key_out w:u_dut.counted_out
cutpoint w:u_dut.evt_count w:u_dut.bl_occupancy
cutpoint w:u_dut.s4_listed w:u_dut.s8_listed w:u_dut.s8_can_insert
cutpoint w:u_dut.u_age.init_count_r w:u_dut.u_age.init_done_r
prep -top shm_formal

[files]
../rtl/shm_pkg.sv
../rtl/shm_hash_pkg.sv
../rtl/shm_fifo.sv
../rtl/shm_ram_1rw.sv
../rtl/shm_rf_1r1w.sv
../rtl/shm_ram_1r1w.sv
../rtl/shm_remainder.sv
../rtl/shm_key.sv
../rtl/shm_hash.sv
../rtl/shm_bl.sv
../rtl/shm_sketch.sv
../rtl/shm_time_base.sv
../rtl/shm_scan_sched.sv
../rtl/shm_sweep.sv
../rtl/shm_verdict_out.sv
../rtl/shm_age.sv
../rtl/shm_axil_slave.sv
../rtl/shm_bank_commit.sv
../rtl/shm_cfg_bus.sv
../rtl/shm_cfg.sv
../rtl/shm_evt.sv
../rtl/shm_top.sv
shm_shadow.sv
shm_formal.sv
