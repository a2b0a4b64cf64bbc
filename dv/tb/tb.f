+incdir+dv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
formal/shm_shadow.sv
formal/shm_props.sv
