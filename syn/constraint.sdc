current_design $::env(DESIGN_NAME)

set clk_period 2500

# The neighbours of a block drive and sample its ports from registers, so a tenth of
# the cycle is left outside the block for the clock-to-output time and the wire.
set input_max 250
set input_min 25
set output_max 250
set output_min -25

# the clock trees of two blocks are balanced only when the blocks are joined, so every
# port also carries 20 ps for the skew between a neighbour's register and the reference
# register below, about the skew that clock tree synthesis leaves inside one block.
# it widens the maximum and the minimum delays on both sides of a boundary, because
# either side can hold the logic of a path that crosses it.
set skew_allowance 20
set input_max [expr {$input_max + $skew_allowance}]
set input_min [expr {$input_min - $skew_allowance}]
set output_max [expr {$output_max + $skew_allowance}]
set output_min [expr {$output_min - $skew_allowance}]

# the ideal clock stands in for a tree of about four buffers until clock tree synthesis
set tree_latency 100

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_latency $tree_latency [get_clocks clk]

# A neighbour's registers sit behind a clock tree like this block's own, so the port
# delays are given against the clock at one of the block's own registers. The
# neighbour's clock then follows the tree at each corner. A fixed latency cannot,
# because the tree is more than twice as deep at WC as at BC. The register with the
# first name is taken so that every run of a block picks the same one.
set reference_pin ""
foreach pin [all_registers -clock_pins] {
  if { $reference_pin == "" ||
       [string compare [get_full_name $pin] [get_full_name $reference_pin]] < 0 } {
    set reference_pin $pin
  }
}

set_input_delay -max $input_max -clock clk -reference_pin $reference_pin \
  [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk -reference_pin $reference_pin \
  [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $reference_pin [all_outputs]
