read_slang -D SYNTHESIS --empty-blackboxes --top shm_vol_top -f rtl/shm_vol.f syn/macros_bb.sv
hierarchy -check -top shm_vol_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
