# values come back in the liberty time unit, picoseconds on this platform
proc picoseconds { value } {
  return [format "%.0f" $value]
}

# cells on the data path, not counting the launching register
proc logic_depth { path_end } {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [string first "/" [get_full_name $pin]] >= 0 &&
         [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  if { [string first "/" [get_full_name [get_property $path_end startpoint]]] >= 0 } {
    incr depth -1
  }
  return $depth
}

proc path_line { label path_end } {
  puts [format "%-28s slack %6s ps  depth %3d  %s -> %s" $label \
    [picoseconds [get_property $path_end slack]] [logic_depth $path_end] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

proc worst_to { corner label pins } {
  if { [llength $pins] == 0 } {
    puts [format "%-28s no endpoints" $label]
    return
  }
  set path_ends [find_timing_paths -path_delay max -corner $corner -to $pins]
  if { [llength $path_ends] == 0 } {
    puts [format "%-28s unconstrained" $label]
    return
  }
  path_line $label [lindex $path_ends 0]
}

proc worst_from { corner label pins } {
  if { [llength $pins] == 0 } {
    puts [format "%-28s no start points" $label]
    return
  }
  set path_ends [find_timing_paths -path_delay max -corner $corner -from $pins]
  if { [llength $path_ends] == 0 } {
    puts [format "%-28s unconstrained" $label]
    return
  }
  path_line $label [lindex $path_ends 0]
}

# black boxes of the block, each timed through the liberty model of its own run
proc black_boxes { } {
  if { [info exists ::env(SYNTH_BLACKBOXES)] } {
    return $::env(SYNTH_BLACKBOXES)
  }
  return {}
}

# A liberty model has timing checks, so OpenSTA counts a black box among the registers.
proc black_box_instances { } {
  set names [dict create]
  foreach box [black_boxes] {
    foreach cell [get_cells -quiet -filter "ref_name == $box" *] {
      dict set names [get_full_name $cell] 1
    }
  }
  return $names
}

proc own_register_count { } {
  set boxes [black_box_instances]
  set count 0
  foreach cell [all_registers -cells] {
    if { ![dict exists $boxes [get_full_name $cell]] } {
      incr count
    }
  }
  return $count
}

# input pins and output ports on the nets that the given pins or ports drive
proc loads_of { drivers } {
  set loads {}
  foreach driver $drivers {
    # a port has no -of_objects view, but its net carries its name
    if { [get_ports -quiet [get_full_name $driver]] != "" } {
      set nets [get_nets -quiet [get_full_name $driver]]
    } else {
      set nets [get_nets -quiet -of_objects $driver]
    }
    foreach net $nets {
      foreach load [get_pins -quiet -of_objects $net -filter "direction == input"] {
        lappend loads $load
      }
      foreach port [get_ports -quiet -of_objects $net -filter "direction == output"] {
        lappend loads $port
      }
    }
  }
  return $loads
}

# The reset registers of the given stage after the rst_n port whose every load lies in a
# unit instance (u_*), found from the netlist so that no register name is assumed.
proc unit_reset_registers { stages } {
  set registers [dict create]
  foreach cell [all_registers -cells] {
    dict set registers [get_full_name $cell] $cell
  }
  set drivers [get_ports rst_n]
  set found {}
  for { set stage 0 } { $stage < $stages } { incr stage } {
    set found {}
    foreach load [loads_of $drivers] {
      set name [file dirname [get_full_name $load]]
      if { [dict exists $registers $name] } {
        lappend found [dict get $registers $name]
      }
    }
    set drivers {}
    foreach cell $found {
      lappend drivers {*}[get_pins -of_objects $cell -filter "direction == output"]
    }
  }
  set into_units {}
  foreach cell $found {
    set inside 1
    foreach load [loads_of [get_pins -of_objects $cell -filter "direction == output"]] {
      if { ![string match "u_*" [get_full_name $load]] } {
        set inside 0
      }
    }
    if { $inside } {
      lappend into_units $cell
    }
  }
  if { [llength $into_units] == 0 } {
    error "no reset register that drives a unit alone"
  }
  puts "reset registers into units [llength $into_units]"
  return $into_units
}

if { $::env(TIMING_STAGE) == "netlist" } {
  # OpenROAD needs a LEF view of every cell, which a black box does not have, so a block
  # with black boxes is timed from the yosys netlist in OpenSTA alone.
  define_corners {*}$::env(CORNERS)
  foreach corner $::env(CORNERS) {
    set libraries $::env(${corner}_LIB_FILES)
    foreach box [black_boxes] {
      set model $::env(BLACKBOX_MODEL_DIR)/${box}_$corner.lib
      if { ![file exists $model] } {
        error "no timing model $model of black box $box, synthesize that block first"
      }
      lappend libraries $model
    }
    foreach library $libraries {
      read_liberty -corner $corner $library
    }
  }
  read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
  link_design -no_black_boxes $::env(DESIGN_NAME)
  read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc

  # The register block's reset register, the second after rst_n, drives that block alone,
  # whose net is buffered only in the block's own layout and timed there from its rst_n
  # port. The rst_n port and the net from the first reset register to the tiles are timed.
  # The register block is flattened into the fabric netlist, so its register is found by name.
  set csr_reset [get_cells -quiet {csr_reset_q*}]
  if { [llength $csr_reset] != 1 } {
    error "no single reset register of the register block in the fabric netlist"
  }
  set_false_path -from $csr_reset
} elseif { $::env(TIMING_STAGE) == "final" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    estimate_parasitics -placement
  }
} else {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_synth.odb 1_synth.sdc

  if { $::env(DESIGN_NAME) == "phk_node" } {
    # The tile is never placed, so its rst_n port and its own reset register are timed
    # here. Each unit's reset register drives that unit alone, whose net is buffered only
    # in the unit's own layout and timed there from its rst_n port.
    set_false_path -from [unit_reset_registers 1]
  } else {
    # A unit's reset net is not buffered until placement, so its paths are left out of
    # the synthesis report. They are timed from placement on.
    set_false_path -from [get_ports rst_n]
  }
}

# summary
puts "stage $::env(TIMING_STAGE)"
puts "instances [llength [get_cells *]]"
puts "macros [llength [get_cells -filter "ref_name =~ fake*" *]]"
foreach box [black_boxes] {
  puts "black boxes $box [llength [get_cells -filter "ref_name == $box" *]]"
}
puts "registers [own_register_count]"

# routed nets, counting signal nets with a driver and at least one load
if { $::env(TIMING_STAGE) == "final" } {
  set signal_nets 0
  set routed_nets 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in { POWER GROUND } } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    incr signal_nets
    if { [$net getWire] != "NULL" } {
      incr routed_nets
    }
  }
  puts "nets routed $routed_nets of $signal_nets"
}

# path groups of the block, when it lists them
set has_stages [file exists $::env(SYN_STAGES)]
if { $has_stages } {
  source $::env(SYN_STAGES)
  if { [llength [info procs stage_counts]] > 0 } {
    foreach line [stage_counts] {
      puts $line
    }
  }
}

foreach corner $::env(CORNERS) {
  puts ""
  puts "corner $corner"
  # each search frees the path ends of the one before, so use them at once, and the
  # paths come one per group, so they are sorted to put the worst group first
  foreach { label delay } { "worst setup" max "worst hold" min } {
    set path_ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack]
    if { [llength $path_ends] > 0 } {
      path_line $label [lindex $path_ends 0]
    }
  }
  puts "setup tns [picoseconds [total_negative_slack -corner $corner -max]] ps"
  puts "hold tns [picoseconds [total_negative_slack -corner $corner -min]] ps"

  # per-stage endpoints of the block
  if { $has_stages } {
    foreach { label pins } [stage_endpoints] {
      worst_to $corner "to $label" $pins
    }
    if { [llength [info procs stage_startpoints]] > 0 } {
      foreach { label pins } [stage_startpoints] {
        worst_from $corner "from $label" $pins
      }
    }
  }
}

# worst paths in full
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 20 \
    -endpoint_path_count 1 -format end
  report_checks -path_delay max -corner $corner -fields { fanout cap slew } \
    -digits 1
  report_checks -path_delay min -corner $corner -digits 1
}

# A block that stands as a black box in another gets a liberty model per corner. The
# clock latency is taken out first, because the block that reads the model puts its
# own latency on the clock pin.
if { [info exists ::env(TIMING_MODEL_CELL)] && $::env(TIMING_MODEL_CELL) != "" } {
  set cell $::env(TIMING_MODEL_CELL)
  set_clock_latency 0 [get_clocks clk]
  foreach corner $::env(CORNERS) {
    write_timing_model -scene $corner -library_name ${cell}_$corner -cell_name $cell \
      $::env(RESULTS_DIR)/${cell}_$corner.lib
    puts "timing model $::env(RESULTS_DIR)/${cell}_$corner.lib"
  }
}
