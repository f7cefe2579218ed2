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

# Drive and load
# Every port gets the cell that drives it and the wire and cell inputs that it drives
# outside the block, so that a block laid out alone sees real edges and loads at its
# boundary. The loads are in fF, from a signal wire of about 0.17 fF/um and cell inputs
# of 0.5 to 1.1 fF in the ASAP7 RVT Liberty files. The delay of a driving cell into its
# load comes on top of the input delay.

# A neighbour unit of the tile is laid out by this flow, which puts a buffer of at
# least BUFx2 on every output port, and lies within about 50 um. The load is 50 um of
# wire and three cell inputs.
set unit_driver BUFx2_ASAP7_75t_R
set unit_load 11

# Links between tiles, the line card ports and the register block nets to every tile
# are repeated wires, so the block sees the last repeater and one segment of about
# 100 um before the first cell of the far side.
set tile_driver BUFx4_ASAP7_75t_R
set tile_load 19

# A reset register drives rst_n over up to 100 um of wire, and the block buffers it
# behind the port like any other input.
set reset_driver DFFHQNx2_ASAP7_75t_R
set reset_load 19

# the last buffer of the clock tree outside and about 30 um of clock wire to the root
set clock_driver BUFx4_ASAP7_75t_R
set clock_load 5

# ports that leave the tile
set tile_port_patterns [dict create \
  phk_ack_router_flat {in_* out_*} \
  phk_csr_flat {p* irq tile_*} \
  phk_egress_flat {m_axis_*} \
  phk_egress_output_flat {m_axis_*} \
  phk_fabric {s_axis_* m_axis_* p* irq} \
  phk_ingress_flat {s_axis_*} \
  phk_node {link_* ack_* s_axis_* m_axis_* csr_*} \
  phk_router_flat {in_* out_*} \
  phk_router_input_flat {in_*} \
  phk_router_output_flat {out_*} \
  phk_tile_stats_flat {csr_*}]
set tile_inputs {}
set tile_outputs {}
if { [dict exists $tile_port_patterns $::env(DESIGN_NAME)] } {
  foreach pattern [dict get $tile_port_patterns $::env(DESIGN_NAME)] {
    lappend tile_inputs {*}[get_ports -quiet -filter "direction == input" $pattern]
    lappend tile_outputs {*}[get_ports -quiet -filter "direction == output" $pattern]
  }
}

# a later command on a port takes the place of an earlier one
set_driving_cell -lib_cell $unit_driver -pin Y [all_inputs -no_clocks]
set_load $unit_load [all_inputs -no_clocks]
set_load $unit_load [all_outputs]
if { [llength $tile_inputs] > 0 } {
  set_driving_cell -lib_cell $tile_driver -pin Y $tile_inputs
  set_load $tile_load $tile_inputs
}
if { [llength $tile_outputs] > 0 } {
  set_load $tile_load $tile_outputs
}
set_driving_cell -lib_cell $reset_driver -from_pin CLK -pin QN [get_ports rst_n]
set_load $reset_load [get_ports rst_n]
set_load $clock_load [get_ports clk]

# The tile and the fabric are only timed before clock tree synthesis, where a driving cell
# on the clock port would be charged the whole unbuffered clock net and their timing models
# would carry that delay as a clock tree path of over 20 ns. Their clock port gets the
# transition of the buffer instead.
if { $::env(DESIGN_NAME) in {phk_node phk_fabric} } {
  set_input_transition 20 [get_ports clk]
} else {
  set_driving_cell -lib_cell $clock_driver -pin Y [get_ports clk]
}
