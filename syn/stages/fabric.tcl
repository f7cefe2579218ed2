# The fabric holds the register block and the tiles as black boxes, so its endpoints
# are its own registers, the tile pins by kind and the outputs.
proc tile_pins { direction } {
  return [get_pins -quiet -of_objects [get_cells -quiet -filter "ref_name == phk_node" *] \
    -filter "direction == $direction"]
}

proc port_of { pin } {
  regexp {/([^/\[]+)[^/]*$} [get_full_name $pin] -> port
  return $port
}

proc stage_endpoints { } {
  set boxes [black_box_instances]
  set registers {}
  foreach pin [all_registers -data_pins] {
    if { ![dict exists $boxes [file dirname [get_full_name $pin]]] } {
      lappend registers $pin
    }
  }
  set groups [dict create "registers" $registers "tile link inputs" {} \
    "tile register inputs" {} "tile line-card inputs" {}]
  foreach pin [tile_pins input] {
    switch -glob [port_of $pin] {
      clk -
      rst_n -
      node_id {}
      csr_* {
        dict lappend groups "tile register inputs" $pin
      }
      s_axis_* -
      m_axis_* {
        dict lappend groups "tile line-card inputs" $pin
      }
      default {
        dict lappend groups "tile link inputs" $pin
      }
    }
  }
  dict set groups "outputs" [all_outputs]
  return $groups
}
