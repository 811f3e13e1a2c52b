# Yosys synthesis of one unit onto ASAP7, run by syn/unit_timing.sh
yosys -import

set top $::env(UNIT_TOP)
set out_dir $::env(UNIT_OUT)
set sources [regexp -all -inline {\S+} $::env(UNIT_SOURCES)]
set cell_libs [regexp -all -inline {\S+} $::env(UNIT_CELL_LIBS)]
set seq_lib $::env(UNIT_SEQ_LIB)

set cell_lib_args {}
foreach lib $cell_libs {
  lappend cell_lib_args -liberty $lib
}

# Cell views, so that checks after mapping know every pin direction
proc read_cell_views {cell_libs} {
  foreach lib $cell_libs {
    read_liberty -lib $lib
  }
}

# Read and flatten, RAM wrappers stay black boxes
read_cell_views $cell_libs
read_slang -D SYNTHESIS --top $top {*}$sources
hierarchy -check -top $top
synth -flatten -noabc -top $top
opt_clean -purge

# Map onto the slow-corner cells
dfflibmap -liberty $seq_lib
# A constraint file turns on ABC's buffering and sizing, which the high-fanout
# enables and selects need before any placement-based repair
set constr [open $out_dir/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 2.0"
close $constr
abc -D 2353 -constr $out_dir/abc.constr {*}$cell_lib_args
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
splitnets -ports
opt_clean -purge

# The timing view has one cell for every RAM shape
setparam -unset DEPTH -unset WIDTH -unset ADDR_PINS -unset DATA_PINS t:cnk_ram_1p t:cnk_ram_2p

# Results
tee -o $out_dir/synth_check.txt check -assert
tee -o $out_dir/synth_stat.txt stat {*}$cell_lib_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/$top.netlist.v

# Cells per submodule, from a pass of its own that keeps the hierarchy. It runs
# after the timed netlist is written, because Yosys numbers its internal names
# across passes and the flat mapping would come out slightly different.
if {[info exists ::env(UNIT_HIER_STAT)] && $::env(UNIT_HIER_STAT) ne ""} {
  design -reset
  read_cell_views $cell_libs
  read_slang -D SYNTHESIS --keep-hierarchy --top $top {*}$sources
  hierarchy -check -top $top
  synth -noabc -top $top
  dfflibmap -liberty $seq_lib
  abc -D 2353 {*}$cell_lib_args
  opt_clean -purge
  tee -o $out_dir/synth_hier_stat.txt stat -top $top {*}$cell_lib_args
}
