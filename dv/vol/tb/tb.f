dv/vol/tb/tb_vol_pkg.sv
dv/vol/tb/tb_vol_top.sv
dv/vol/tb/tb_vol_power.sv
formal/vol/shm_vol_shadow.sv
formal/vol/shm_vol_props.sv
