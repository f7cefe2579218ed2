# Register inputs of the egress grouped by the unit that holds them. Flops that yosys
# built from small arrays have no name, so they land in "unnamed".
set egress_units { landing decide writer pages desc store reader output grant }

proc stage_endpoints { } {
  global egress_units
  set groups [dict create]
  foreach unit $egress_units {
    dict set groups $unit {}
  }
  dict set groups "top level" {}
  dict set groups "unnamed" {}
  foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    if { [regexp {^u_egress\.u_([a-z]+)[./]} $name -> unit] && [dict exists $groups $unit] } {
      dict lappend groups $unit $pin
    } elseif { [string match "u_egress.*" $name] } {
      dict lappend groups "top level" $pin
    } else {
      dict lappend groups "unnamed" $pin
    }
  }
  dict lappend groups "outputs" {*}[all_outputs]

  # the push path of the decision and the class queues, also counted in their units above
  set queue_groups [dict create]
  foreach { label pattern } {
    "decide push valid" "u_egress.u_decide.*_push_q*"
    "decide push data" "u_egress.u_decide.*_data_q*"
    "class queue fronts" "u_egress.u_reader.u_classes.front_q*"
    "class queue links" "u_egress.u_reader.u_classes.following_q*"
    "class queue count" "u_egress.u_reader.u_classes.count_q*"
    "ack queue entries" "u_egress.u_decide.u_acks.entries*"
    "ack queue count" "u_egress.u_decide.u_acks.count*"
  } {
    dict set queue_groups $label {}
    foreach pin [all_registers -data_pins] {
      if { [string match $pattern [get_full_name $pin]] } {
        dict lappend queue_groups $label $pin
      }
    }
  }
  return [dict merge $groups $queue_groups]
}

proc stage_startpoints { } {
  set macro_outputs [get_pins -quiet -of_objects \
    [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"] -filter "direction == output"]
  return [list \
    "link inputs"      [get_ports -quiet {in_valid* in_vc* in_flit*}] \
    "ready inputs"     [get_ports -quiet {m_axis_tready ack_ready}] \
    "ram read data"    $macro_outputs \
    "flops"            [all_registers -clock_pins -edge_triggered]]
}
