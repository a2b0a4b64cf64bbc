dv/vol/tb/tb_vol_pkg.sv
dv/vol/tb/tb_vol_top.sv
dv/vol/tb/tb_vol_power.sv
