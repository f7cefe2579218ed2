interface phk_egress_init_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // static word of a descriptor, written at its decision
  logic               valid;
  logic [ DESC_W-1:0] desc;
  logic [ PAGE_W-1:0] pages;
  logic [ NODE_W-1:0] src;
  logic [CLASS_W-1:0] cls;

  modport decide(output valid, output desc, output pages, output src, output cls);

  modport tables(input valid, input desc, input pages, input src, input cls);
endinterface
