interface phk_router_ecc_if
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES
);

  localparam int unsigned VC_INDEX_W = $clog2(2 * CLASSES);

  // events of the arriving flit
  logic                  arrival_corrected;
  logic                  arrival_uncorrected;
  logic                  arrival_repaired;
  logic [VC_INDEX_W-1:0] arrival_vc;

  // events of the side RAM word read in the previous cycle
  logic                  side_corrected;
  logic                  side_uncorrected;
  logic                  side_repaired;
  logic [VC_INDEX_W-1:0] side_vc;

  modport unit(
      output arrival_corrected,
      output arrival_uncorrected,
      output arrival_repaired,
      output arrival_vc,
      output side_corrected,
      output side_uncorrected,
      output side_repaired,
      output side_vc
  );
endinterface
