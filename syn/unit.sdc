# Unit-level constraints for syn/unit_timing.sh, slow corner, times in ps
set clock_period 2353.0

# Inputs come from a neighbour's flops, so they arrive one clock-to-output and
# some wire after the edge. Outputs must leave the same share for the next unit.
set input_delay 500.0
set output_delay 500.0

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50.0 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay $input_delay -clock clk $data_inputs
set_output_delay $output_delay -clock clk [all_outputs]
set_input_transition 40.0 $data_inputs
set_load 2.0 [all_outputs]

# The reset is an unbuffered net before placement, so only data pins are timed
set_false_path -from [get_ports i_rst_n]

# RAM black boxes: read data 500 ps after the clock, 100 ps setup on every
# input. The figures sit in syn/cnk_ram_1p_bb.lib, which gives the reason.
