yosys -import

set filelist $::env(RPK_FILELIST)
set out $::env(RPK_OUT)
set cell_libs $::env(RPK_CELL_LIBS)
set macro_libs $::env(RPK_MACRO_LIBS)
set top [expr {[info exists ::env(RPK_TOP)] ? $::env(RPK_TOP) : "rpk_top"}]
set period 2500
set flow_common $::env(FLOW_HOME)/platforms/common
set syn_dir [file dirname [file normalize [info script]]]

set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set abc_libs {}
foreach lib $cell_libs {
  lappend abc_libs -liberty $lib
}
set seq_lib [lsearch -inline $cell_libs *SEQ*]

# LIBRARIES
# Cells and macros are read as blackboxes so that the wrappers can
# instantiate them directly.
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}

# ELABORATION
read_slang -D RPK_ASAP7 -f $filelist --top $top
hierarchy -check -top $top

# The vault banks have no reader until the secret path exists, and every
# macro must stay in the netlist for area and placement.
setattr -set keep 1 t:fakeram_256x64 t:fakeregfile_64x64

# GENERIC SYNTHESIS
# Adders take the parallel-prefix carry map of the stock flow.
set extra_map [list -extra-map $flow_common/lcu_kogge_stone.v]
synth -top $top -flatten -noabc -run :fine {*}$extra_map
tee -q -o $out/memories.txt select -list t:\$mem_v2
synth -top $top -flatten -noabc -run fine: {*}$extra_map
opt_clean -purge

# TECHNOLOGY MAPPING
dfflibmap -liberty $seq_lib {*}$dont_use
opt -purge
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 4"
close $constr
abc -D $period -constr $out/abc.constr -script $syn_dir/abc.script {*}$abc_libs {*}$dont_use
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
splitnets
opt_clean -purge
insbuf -buf BUFx2_ASAP7_75t_R A Y
autoname

# REPORTS
tee -q -o $out/check.txt check -mapped
set stat_libs {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -q -o $out/stat.txt stat {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
