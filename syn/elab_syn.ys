read_slang -D SYNTHESIS --empty-blackboxes --top shm_syn_top -f rtl/shm_syn.f syn/macros_bb.sv
hierarchy -check -top shm_syn_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
