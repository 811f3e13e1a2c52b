# Yosys synthesis of one unit, or of cnk_top around black-box units, onto ASAP7
yosys -import

set top $::env(SYNTH_TOP)
set out_dir $::env(SYNTH_OUT)
set sources [regexp -all -inline {\S+} $::env(SYNTH_SOURCES)]
set blackboxes [regexp -all -inline {\S+} $::env(SYNTH_BLACKBOXES)]
set cell_libs [regexp -all -inline {\S+} $::env(SYNTH_CELL_LIBS)]
set macro_libs [regexp -all -inline {\S+} $::env(SYNTH_MACRO_LIBS)]
set seq_lib $::env(SYNTH_SEQ_LIB)

# Cell views, so that checks after mapping know every pin direction
foreach lib $cell_libs {
  read_liberty -lib $lib
}

# Read and flatten, macros and the units named as black boxes stay cells
set blackbox_args {}
foreach module $blackboxes {
  lappend blackbox_args --blackboxed-module $module
}
read_slang -D SYNTHESIS -D CNK_RAM_MACROS --top $top {*}$blackbox_args {*}$sources
hierarchy -check -top $top
synth -flatten -noabc -top $top
opt_clean -purge

# Map onto the slow-corner cells, with ABC buffering and sizing as in the
# unit timing flow
dfflibmap -liberty $seq_lib
set abc_libs {}
foreach lib $cell_libs {
  lappend abc_libs -liberty $lib
}
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 2.0"
close $constr
abc -D 2353 -constr $out_dir/abc.constr {*}$abc_libs
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Results, with the macro areas from their own liberty files
tee -o $out_dir/synth_check.txt check -assert
set stat_libs {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -o $out_dir/synth_stat.txt stat {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.v
