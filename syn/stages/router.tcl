# Register inputs of the router grouped by the pipeline stage that ends at them.
# The first matching pattern wins, and whatever matches none lands in "other".
set router_stage_patterns {
  "1 buffer write"          {u_buffer\..*/(wdata_in|waddr_in|wen_in)}
  "1 side registers"        {u_input\.(birth_q|held_q|side_)}
  "1 iteration 1, input"    {u_input\.(first_|elapsed_q)}
  "1 iteration 1, result"   {u_switch_alloc\.(request_q|escape_q|in_matched_q|out_matched_q)}
  "2 buffer read address"   {u_buffer\..*/(raddr_in|ren_in)}
  "2 input vc state"        {u_input\.(read_ptr|write_ptr|fill|active|alloc_|credit_)}
  "2 output vc state"       {u_output\.(credits|busy|owner|credit_sum|slot_)}
  "2 arbiter state"         {(pointer_q|quota_q|bucket_q|in_profile_q|charged_q)}
  "2 age arbiter state"     {(ahead_q|priority_mask)}
  "2 crossbar select"       {u_crossbar\.}
  "3 output register"       {u_output\.(link_|out_link\.)}
}

proc stage_endpoints { } {
  global router_stage_patterns
  set groups [dict create]
  foreach { label pattern } $router_stage_patterns {
    dict set groups $label {}
  }
  dict set groups "other" {}
  foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    set group "other"
    foreach { label pattern } $router_stage_patterns {
      if { [regexp $pattern $name] } {
        set group $label
        break
      }
    }
    dict lappend groups $group $pin
  }
  dict lappend groups "outputs" {*}[all_outputs]
  return $groups
}

# Start points by the pipeline stage that launches them.
proc stage_startpoints { } {
  set link_inputs [get_ports -quiet {in_valid* in_vc* in_flit*}]
  set macro_outputs [get_pins -quiet -of_objects [get_cells -quiet -hierarchical -filter "ref_name =~ fake*"] -filter "direction == output"]
  return [list \
    "link inputs"        $link_inputs \
    "buffer read data"   $macro_outputs \
    "flops"              [all_registers -clock_pins -edge_triggered]]
}
