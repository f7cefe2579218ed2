interface phk_router_read_if
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES
);

  localparam int unsigned VC_INDEX_W = $clog2(2 * CLASSES);

  // buffer read for the slot in stage 2, data in stage 3
  logic                          valid;
  logic         [    PORT_W-1:0] port;
  logic         [VC_INDEX_W-1:0] out_vc;
  logic                          head;
  logic                          top;
  logic         [VC_INDEX_W-1:0] vc;
  stored_flit_t                  flit;

  modport unit(
      output valid,
      output port,
      output out_vc,
      output head,
      output top,
      output vc,
      output flit
  );

  modport crossbar(input flit);
endinterface
