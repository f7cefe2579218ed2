interface phk_router_send_if
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES
);

  localparam int unsigned VC_INDEX_W = $clog2(2 * CLASSES);

  // sends decided this cycle on one output port
  logic                  first_valid;
  logic [VC_INDEX_W-1:0] first_vc;
  logic                  first_head;
  logic                  first_tail;
  logic [    PORT_W-1:0] first_source;
  logic                  second_valid;
  logic [VC_INDEX_W-1:0] second_vc;
  logic                  second_head;
  logic                  second_tail;
  logic [    PORT_W-1:0] second_source;

  modport unit(
      input first_valid,
      input first_vc,
      input first_head,
      input first_tail,
      input first_source,
      input second_valid,
      input second_vc,
      input second_head,
      input second_tail,
      input second_source
  );
endinterface
