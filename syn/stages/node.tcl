# Register inputs of the tile grouped by the unit that holds them. The units keep
# their own modules in synthesis, so pin names start with the instance path.
set tile_units { ingress admit router egress ack_router stats }

proc unit_of { name } {
  if { [regexp {^u_([a-z_]+)[./]} $name -> unit] } {
    return $unit
  }
  return ""
}

proc count_by_unit { cells } {
  global tile_units
  set counts [dict create]
  foreach unit [concat $tile_units other] {
    dict set counts $unit 0
  }
  foreach cell $cells {
    set unit [unit_of [get_full_name $cell]]
    if { ![dict exists $counts $unit] } {
      set unit "other"
    }
    dict incr counts $unit
  }
  return $counts
}

# cells, registers and macros of each unit, the macros counted among the cells
proc stage_counts { } {
  global tile_units
  set cells [count_by_unit [get_cells *]]
  set registers [count_by_unit [all_registers -cells]]
  set macros [count_by_unit [get_cells -filter "ref_name =~ fake*" *]]
  set lines {}
  foreach unit [concat $tile_units other] {
    lappend lines [format "unit %-12s cells %7d  registers %6d  macros %3d" $unit \
      [dict get $cells $unit] [dict get $registers $unit] [dict get $macros $unit]]
  }
  return $lines
}

proc stage_endpoints { } {
  global tile_units
  set groups [dict create]
  foreach unit $tile_units {
    dict set groups $unit {}
  }
  dict set groups "other" {}
  foreach pin [all_registers -data_pins] {
    set unit [unit_of [get_full_name $pin]]
    if { [dict exists $groups $unit] } {
      dict lappend groups $unit $pin
    } else {
      dict lappend groups "other" $pin
    }
  }
  dict lappend groups "outputs" {*}[all_outputs]
  return $groups
}

proc stage_startpoints { } {
  set macro_outputs [get_pins -quiet -of_objects \
    [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"] -filter "direction == output"]
  return [list \
    "link inputs"      [get_ports -quiet {link_in_valid* link_in_vc* link_in_flit*}] \
    "line-card inputs" [get_ports -quiet {s_axis_* m_axis_tready}] \
    "ram read data"    $macro_outputs \
    "flops"            [all_registers -clock_pins -edge_triggered]]
}
