interface phk_egress_retire_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // packet delivered or retired by the reader, whose acknowledgement is due
  logic              valid;
  logic [DESC_W-1:0] desc;

  modport reader(output valid, output desc);

  modport decide(input valid, input desc);
endinterface
