# Whole-engine constraints for make synth, slow corner, times in ps
set clock_period 2353.0

# The SoC side launches and captures every port on the same clock. We give
# the fabric outside the engine 30% of the cycle on each side, and keep the
# minimum delays for the hold checks after clock tree synthesis.
set input_delay_max 700.0
set input_delay_min 50.0
set output_delay_max 700.0
set output_delay_min 0.0

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50.0 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_input_transition 40.0 $data_inputs
set_load 2.0 [all_outputs]

# The reset is an unbuffered net before placement, so only data pins are
# timed here. The reset tree is built and timed in the layout flow.
set_false_path -from [get_ports i_rst_n]
