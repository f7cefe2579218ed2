module phk_router_input_flat
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic         [   TIME_W-1:0]          now,
    input  logic                                  in_valid,
    input  logic         [     VC_W-1:0]          in_vc,
    input  flit_t                                 in_flit,
    output logic                                  in_credit_valid,
    output logic         [     VC_W-1:0]          in_credit_vc,
    output logic         [      VCS-1:0]          front_valid,
    output logic         [      VCS-1:0]          front_head,
    output logic         [      VCS-1:0]          front_tail,
    output route_t       [      VCS-1:0]          front_route,
    output logic         [      VCS-1:0]          front_ordered,
    output logic         [      VCS-1:0][AGE_W-1:0] front_level,
    output logic         [      VCS-1:0]          active,
    output logic         [      VCS-1:0][PORT_W-1:0] alloc_port,
    output logic         [      VCS-1:0]          alloc_escape,
    input  logic                                  first_valid,
    input  logic         [VC_INDEX_W-1:0]         first_vc,
    input  logic         [   PORT_W-1:0]          first_port,
    input  logic                                  first_escape,
    input  logic                                  second_valid,
    input  logic         [VC_INDEX_W-1:0]         second_vc,
    input  logic         [   PORT_W-1:0]          second_port,
    input  logic                                  second_escape,
    output logic                                  read_valid,
    output logic         [   PORT_W-1:0]          read_port,
    output logic         [VC_INDEX_W-1:0]         read_out_vc,
    output logic                                  read_head,
    output logic         [VC_INDEX_W-1:0]         read_vc,
    output stored_flit_t                          read_flit,
    output logic                                  ecc_corrected,
    output logic                                  ecc_uncorrected,
    output logic                                  hdr_repaired,
    output logic         [VC_INDEX_W-1:0]         arrival_vc,
    output logic                                  side_corrected,
    output logic                                  side_uncorrected,
    output logic                                  side_repaired,
    output logic         [VC_INDEX_W-1:0]         side_vc
);

  phk_link_if in_link ();

  assign in_link.valid = in_valid;
  assign in_link.vc = in_vc;
  assign in_link.flit = in_flit;
  assign in_credit_valid = in_link.credit_valid;
  assign in_credit_vc = in_link.credit_vc;

  phk_input_unit #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_input (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .in_link         (in_link),
      .front_valid     (front_valid),
      .front_head      (front_head),
      .front_tail      (front_tail),
      .front_route     (front_route),
      .front_ordered   (front_ordered),
      .front_level     (front_level),
      .active          (active),
      .alloc_port      (alloc_port),
      .alloc_escape    (alloc_escape),
      .first_valid     (first_valid),
      .first_vc        (first_vc),
      .first_port      (first_port),
      .first_escape    (first_escape),
      .second_valid    (second_valid),
      .second_vc       (second_vc),
      .second_port     (second_port),
      .second_escape   (second_escape),
      .read_valid      (read_valid),
      .read_port       (read_port),
      .read_out_vc     (read_out_vc),
      .read_head       (read_head),
      .read_vc         (read_vc),
      .read_flit       (read_flit),
      .ecc_corrected   (ecc_corrected),
      .ecc_uncorrected (ecc_uncorrected),
      .hdr_repaired    (hdr_repaired),
      .arrival_vc      (arrival_vc),
      .side_corrected  (side_corrected),
      .side_uncorrected(side_uncorrected),
      .side_repaired   (side_repaired),
      .side_vc         (side_vc)
  );

endmodule
