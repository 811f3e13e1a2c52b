`verilator_config

// Line and branch coverage counts the RTL only
coverage_off -file "*dv/tb/*"
