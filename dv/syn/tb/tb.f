+incdir+dv/syn/tb
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/tb_stream.sv
dv/syn/tb/tb_syn_bind.sv
dv/syn/tb/tb_syn_records.sv
dv/syn/tb/tb_syn_power.sv
formal/syn/shm_syn_phase_props.sv
formal/syn/shm_syn_shadow.sv
formal/syn/shm_syn_props.sv
