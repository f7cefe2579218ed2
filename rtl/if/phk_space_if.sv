interface phk_space_if;
  import phk_pkg::*;

  logic       valid;
  logic       ready;
  space_msg_t msg;

  modport tx(output valid, input ready, output msg);

  modport rx(input valid, output ready, input msg);

  modport mon(input valid, input ready, input msg);
endinterface
