current_design phk_node_flat

set clk_period 2500

# The neighbours of the tile drive and sample its ports from registers, so a tenth
# of the cycle is left outside the block for the clock-to-output time and the wire.
set input_max 250
set input_min 25
set output_max 250
set output_min -25

create_clock -name clk -period $clk_period [get_ports clk]

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
