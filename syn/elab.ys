read_slang -D SYNTHESIS --top shm_top -F rtl/shm.f rtl/models/fakeram7_2048x39.sv rtl/models/fakeram7_256x256.sv rtl/models/fakeregfile_128x64.sv
blackbox fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
hierarchy -check -top shm_top
proc
opt_clean
check -assert -noinit -mapped
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
