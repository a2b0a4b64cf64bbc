+incdir+dv/vol/tb
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
dv/tb/tb_stream.sv
dv/vol/tb/tb_vol_bind.sv
dv/vol/tb/tb_vol_power.sv
formal/vol/shm_vol_shadow.sv
formal/vol/shm_vol_props.sv
formal/vol/shm_vol_pol_ref.sv
formal/vol/shm_vol_record_chk.sv
formal/vol/shm_vol_ref_bind.sv
