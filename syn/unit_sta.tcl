# OpenSTA run on a unit netlist from syn/unit_synth.tcl, slow corner
set top $::env(UNIT_TOP)
set out_dir $::env(UNIT_OUT)

foreach lib [regexp -all -inline {\S+} $::env(UNIT_CELL_LIBS)] {
  read_liberty $lib
}
foreach lib [regexp -all -inline {\S+} $::env(UNIT_RAM_LIBS)] {
  read_liberty $lib
}
read_verilog $out_dir/$top.netlist.v
link_design $top
read_sdc $::env(UNIT_SDC)

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {slew cap input_pins fanout} -digits 1 > $out_dir/sta_paths.txt
report_checks -path_delay min -digits 1 > $out_dir/sta_hold.txt
set summary [open $out_dir/sta_summary.txt w]
puts $summary "clock_period_ps 2353"
puts $summary "wns_ps [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $summary "tns_ps [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $summary "worst_hold_slack_ps [sta::format_time [sta::worst_slack_cmd min] 1]"
close $summary
report_tns
report_wns
report_worst_slack -max
report_worst_slack -min
