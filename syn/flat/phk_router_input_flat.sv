module phk_router_input_flat
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic         [    TIME_W-1:0]             now,
    input  logic                                      in_valid,
    input  logic         [      VC_W-1:0]             in_vc,
    input  flit_t                                     in_flit,
    output logic                                      in_credit_valid,
    output logic         [      VC_W-1:0]             in_credit_vc,
    output logic         [       VCS-1:0]             front_valid,
    output logic         [       VCS-1:0]             front_head,
    output logic         [       VCS-1:0]             front_tail,
    output route_t       [       VCS-1:0]             front_route,
    output logic         [       VCS-1:0]             front_ordered,
    output logic         [       VCS-1:0][ AGE_W-1:0] front_level,
    output logic         [       VCS-1:0]             active,
    output logic         [       VCS-1:0][PORT_W-1:0] alloc_port,
    output logic         [       VCS-1:0]             alloc_escape,
    input  logic                                      first_valid,
    input  logic         [VC_INDEX_W-1:0]             first_vc,
    input  logic         [    PORT_W-1:0]             first_port,
    input  logic                                      first_escape,
    input  logic                                      second_valid,
    input  logic         [VC_INDEX_W-1:0]             second_vc,
    input  logic         [    PORT_W-1:0]             second_port,
    input  logic                                      second_escape,
    output logic                                      read_valid,
    output logic         [    PORT_W-1:0]             read_port,
    output logic         [VC_INDEX_W-1:0]             read_out_vc,
    output logic                                      read_head,
    output logic                                      read_top,
    output logic         [VC_INDEX_W-1:0]             read_vc,
    output stored_flit_t                              read_flit,
    output logic                                      ecc_corrected,
    output logic                                      ecc_uncorrected,
    output logic                                      hdr_repaired,
    output logic         [VC_INDEX_W-1:0]             arrival_vc,
    output logic                                      side_corrected,
    output logic                                      side_uncorrected,
    output logic                                      side_repaired,
    output logic         [VC_INDEX_W-1:0]             side_vc
);

  phk_link_if in_link ();

  assign in_link.valid = in_valid;
  assign in_link.vc = in_vc;
  assign in_link.flit = in_flit;
  assign in_credit_valid = in_link.credit_valid;
  assign in_credit_vc = in_link.credit_vc;

  phk_router_front_if #(.CLASSES(CLASSES)) front ();
  phk_router_grant_if #(.CLASSES(CLASSES)) grant ();
  phk_router_read_if #(.CLASSES(CLASSES)) read ();
  phk_router_ecc_if #(.CLASSES(CLASSES)) ecc ();

  assign front_valid = front.valid;
  assign front_head = front.head;
  assign front_tail = front.tail;
  assign front_route = front.route;
  assign front_ordered = front.ordered;
  assign front_level = front.level;
  assign active = front.active;
  assign alloc_port = front.alloc_port;
  assign alloc_escape = front.alloc_escape;

  assign grant.first_valid = first_valid;
  assign grant.first_vc = first_vc;
  assign grant.first_port = first_port;
  assign grant.first_escape = first_escape;
  assign grant.second_valid = second_valid;
  assign grant.second_vc = second_vc;
  assign grant.second_port = second_port;
  assign grant.second_escape = second_escape;

  assign read_valid = read.valid;
  assign read_port = read.port;
  assign read_out_vc = read.out_vc;
  assign read_head = read.head;
  assign read_top = read.top;
  assign read_vc = read.vc;
  assign read_flit = read.flit;

  assign ecc_corrected = ecc.arrival_corrected;
  assign ecc_uncorrected = ecc.arrival_uncorrected;
  assign hdr_repaired = ecc.arrival_repaired;
  assign arrival_vc = ecc.arrival_vc;
  assign side_corrected = ecc.side_corrected;
  assign side_uncorrected = ecc.side_uncorrected;
  assign side_repaired = ecc.side_repaired;
  assign side_vc = ecc.side_vc;

  phk_input_unit #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_input (
      .clk    (clk),
      .rst_n  (rst_n),
      .now    (now),
      .in_link(in_link),
      .front  (front),
      .grant  (grant),
      .read   (read),
      .ecc    (ecc)
  );

endmodule
