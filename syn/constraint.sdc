current_design $::env(DESIGN_NAME)

set clk_period 2500

# The neighbours of a block drive and sample its ports from registers, so a tenth of
# the cycle is left outside the block for the clock-to-output time and the wire.
set input_max 250
set input_min 25
set output_max 250
set output_min -25

# A neighbour's registers sit behind a clock tree like this block's own, about four
# buffers and 100 ps deep at the slow corner. The port delays are given against a
# virtual clock with that latency, because against the ideal clock every input
# captured straight into a register fails hold by the depth of the tree.
set tree_latency 100

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name io_clk -period $clk_period

# The port clock latency is given as source latency because the flow propagates every
# clock from clock tree synthesis on, which drops the network latency of a clock.
set_clock_latency -source $tree_latency [get_clocks io_clk]

# the same latency stands in for the tree until clock tree synthesis
set_clock_latency $tree_latency [get_clocks clk]

set_input_delay -max $input_max -clock io_clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock io_clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock io_clk [all_outputs]
set_output_delay -min $output_min -clock io_clk [all_outputs]
