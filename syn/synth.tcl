yosys -import

set flow_home $::env(FLOW_HOME)
set lib_dir [file normalize $::env(SHM_SYN_LIB)]
set out_dir [file normalize $::env(SHM_SYN_OUT)]

# Read the libraries in sorted order, which is the platform order. abc crashed with status B on
# the same files in directory order.
set cell_libs [lsort [glob -directory $lib_dir asap7sc7p5t_*.lib]]
set macro_libs [lsort [glob -directory $lib_dir fake*.lib]]
set seq_lib [glob -directory $lib_dir asap7sc7p5t_SEQ_*.lib]
set macros $::env(SHM_SYN_MACROS)
set top shm_top
set file_list rtl/shm.f
if {[info exists ::env(SHM_SYN_TOP)]} {
  set top $::env(SHM_SYN_TOP)
  set file_list $::env(SHM_SYN_FILES)
}

# clock period from the constraints
set sdc [open syn/shm.sdc r]
set period ""
foreach line [split [read $sdc] "\n"] {
  regexp {^set clock_period\s+([0-9.]+)} $line -> period
}
close $sdc
if {$period eq ""} {
  error "no clock_period in syn/shm.sdc"
}

# platform cell selection
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set cell_args {}
foreach lib $cell_libs {
  lappend cell_args -liberty $lib
}
set lib_args $cell_args
foreach lib $macro_libs {
  lappend lib_args -liberty $lib
}

# cells and macros as black boxes
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}

# design, with an optional size profile
set defines {-D SYNTHESIS}
if {[info exists ::env(SHM_SYN_DEFINES)]} {
  foreach define $::env(SHM_SYN_DEFINES) {
    lappend defines -D $define
  }
}
read_slang {*}$defines --top $top -f $file_list
hierarchy -check -top $top
foreach macro $macros {
  select -assert-min 1 t:$macro
}

# coarse and fine
synth -flatten -top $top -run :fine \
  -extra-map $flow_home/platforms/common/lcu_kogge_stone.v
synth -top $top -run fine:check
chformal -remove
delete t:\$print
# tcl owns rename, so the yosys command is named in full
yosys rename -wire
opt -purge

# flops
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero

# logic onto the standard cells
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -script $flow_home/scripts/abc_speed.script {*}$cell_args {*}$dont_use \
  -constr $out_dir/abc.constr -D $period

# cleanup and ties
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# checks and reports
tee -o $out_dir/check.txt check -assert -mapped
tee -o $out_dir/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
