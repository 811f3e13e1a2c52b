# OpenSTA of the whole engine from the netlists of syn/synth.tcl, slow corner
set out_dir $::env(SYNTH_OUT)

foreach lib [regexp -all -inline {\S+} "$::env(SYNTH_CELL_LIBS) $::env(SYNTH_MACRO_LIBS)"] {
  read_liberty $lib
}
foreach netlist [regexp -all -inline {\S+} $::env(SYNTH_NETLISTS)] {
  read_verilog $netlist
}
link_design cnk_top
read_sdc $::env(SYNTH_SDC)

# Worst paths, then every endpoint below the margin for the per-unit summary
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {slew cap input_pins fanout} -digits 1 > $out_dir/sta_paths.txt
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 -format end \
  -slack_max 300 -digits 1 > $out_dir/sta_endpoints.txt
report_checks -path_delay min -digits 1 > $out_dir/sta_hold.txt

set summary [open $out_dir/sta_summary.txt w]
puts $summary "clock_period_ps 2353"
puts $summary "wns_ps [sta::format_time [sta::worst_slack_cmd max] 1]"
puts $summary "tns_ps [sta::format_time [sta::total_negative_slack_cmd max] 1]"
puts $summary "worst_hold_slack_ps [sta::format_time [sta::worst_slack_cmd min] 1]"
close $summary
report_tns
report_wns
