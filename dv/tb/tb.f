dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
