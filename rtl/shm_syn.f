rtl/shm_fifo.sv
rtl/shm_ram_1rw.sv
rtl/shm_rf_1r1w.sv
rtl/shm_ram_1r1w.sv
rtl/shm_axil_slave.sv
rtl/shm_time_base.sv
rtl/shm_scan_sched.sv
rtl/shm_sweep.sv
rtl/shm_verdict_out.sv
rtl/shm_verdict_check.sv
rtl/shm_evt.sv
rtl/shm_bank_commit.sv
rtl/shm_syn_pkg.sv
rtl/shm_syn_class.sv
rtl/shm_syn_sip_rounds.sv
rtl/shm_syn_sip.sv
rtl/shm_syn_decide.sv
rtl/shm_syn_flow_commit.sv
rtl/shm_syn_flow_table.sv
rtl/shm_syn_flow_pipe.sv
rtl/shm_syn_flow.sv
rtl/shm_syn_age.sv
rtl/shm_syn_cfg_regs.sv
rtl/shm_syn_cfg_ctrl.sv
rtl/shm_syn_cfg_count.sv
rtl/shm_syn_cfg.sv
rtl/shm_syn_top.sv
