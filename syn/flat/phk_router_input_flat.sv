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
    output logic         [       VCS-1:0][ FIT_W-1:0] front_fit,
    output logic         [       VCS-1:0]             front_active,
    output logic         [       VCS-1:0][PORT_W-1:0] front_alloc_port,
    output logic         [       VCS-1:0]             front_alloc_escape,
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
  phk_front_if #(.CLASSES(CLASSES)) front ();
  phk_grant_if #(.CLASSES(CLASSES)) grant ();
  phk_read_if #(.CLASSES(CLASSES)) buffer_read ();

  assign in_link.valid = in_valid;
  assign in_link.vc = in_vc;
  assign in_link.flit = in_flit;
  assign in_credit_valid = in_link.credit_valid;
  assign in_credit_vc = in_link.credit_vc;

  assign front_valid = front.valid;
  assign front_head = front.head;
  assign front_tail = front.tail;
  assign front_route = front.route;
  assign front_ordered = front.ordered;
  assign front_level = front.level;
  assign front_fit = front.fit;
  assign front_active = front.active;
  assign front_alloc_port = front.alloc_port;
  assign front_alloc_escape = front.alloc_escape;

  // the charge flag of a grant goes to the output side only
  assign grant.first_valid = first_valid;
  assign grant.first_vc = first_vc;
  assign grant.first_port = first_port;
  assign grant.first_escape = first_escape;
  assign grant.first_charge = 1'b0;
  assign grant.second_valid = second_valid;
  assign grant.second_vc = second_vc;
  assign grant.second_port = second_port;
  assign grant.second_escape = second_escape;

  assign read_valid = buffer_read.valid;
  assign read_port = buffer_read.port;
  assign read_out_vc = buffer_read.out_vc;
  assign read_head = buffer_read.head;
  assign read_vc = buffer_read.vc;
  assign read_flit = buffer_read.flit;

  phk_input_unit #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_input (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .in_link         (in_link),
      .front           (front),
      .grant           (grant),
      .buffer_read     (buffer_read),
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
