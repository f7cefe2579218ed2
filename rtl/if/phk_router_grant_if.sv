interface phk_router_grant_if
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES
);

  localparam int unsigned VC_INDEX_W = $clog2(2 * CLASSES);

  // first iteration of the next slot
  logic                  first_valid;
  logic [VC_INDEX_W-1:0] first_vc;
  logic [    PORT_W-1:0] first_port;
  logic                  first_escape;

  // second iteration of the current slot
  logic                  second_valid;
  logic [VC_INDEX_W-1:0] second_vc;
  logic [    PORT_W-1:0] second_port;
  logic                  second_escape;

  modport alloc(
      output first_valid,
      output first_vc,
      output first_port,
      output first_escape,
      output second_valid,
      output second_vc,
      output second_port,
      output second_escape
  );

  modport unit(
      input first_valid,
      input first_vc,
      input first_port,
      input first_escape,
      input second_valid,
      input second_vc,
      input second_port,
      input second_escape
  );
endinterface
