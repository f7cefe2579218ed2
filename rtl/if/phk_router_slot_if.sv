interface phk_router_slot_if
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES
);

  localparam int unsigned VC_INDEX_W = $clog2(2 * CLASSES);

  // slot in stage 2 and its flit from the crossbar in stage 3
  logic                          valid;
  logic         [VC_INDEX_W-1:0] vc;
  logic                          head;
  logic                          top;
  logic         [    PORT_W-1:0] source;
  logic         [VC_INDEX_W-1:0] in_vc;
  stored_flit_t                  flit;

  // copy errors of the flit, a cycle after stage 3
  logic                          read_corrected;
  logic                          read_uncorrected;
  logic                          read_repaired;
  logic         [    PORT_W-1:0] read_source;
  logic         [VC_INDEX_W-1:0] read_vc;

  modport crossbar(input valid, input source, output flit);

  modport unit(
      input valid,
      input vc,
      input head,
      input top,
      input source,
      input in_vc,
      input flit,
      output read_corrected,
      output read_uncorrected,
      output read_repaired,
      output read_source,
      output read_vc
  );
endinterface
