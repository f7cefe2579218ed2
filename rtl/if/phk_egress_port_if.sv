interface phk_egress_port_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // head sent past the store, and a chosen head waiting for room
  logic  bypass_valid;
  beat_t bypass_beat;
  logic  head_wait;

  // output stage state
  logic  idle;
  logic  flit;
  logic  discard;

  modport decide(output bypass_valid, output head_wait, input idle, input flit, input discard);

  modport output_stage(
      input bypass_valid,
      input bypass_beat,
      input head_wait,
      output idle,
      output flit
  );
endinterface
