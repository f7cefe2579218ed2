interface phk_egress_port_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // head on the link kept for the bypass, and the bypass of the decided head
  logic  bypass_capture;
  beat_t bypass_beat;
  logic  bypass_valid;

  // output stage state
  logic  idle;
  logic  flit;
  logic  discard;

  modport decide(output bypass_capture, output bypass_valid, input idle, input discard);

  modport output_stage(
      input bypass_capture,
      input bypass_beat,
      input bypass_valid,
      output idle,
      output flit
  );
endinterface
