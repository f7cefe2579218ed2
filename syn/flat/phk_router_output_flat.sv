module phk_router_output_flat
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X     = 8,
    parameter  int unsigned PORT       = PORT_EAST,
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS),
    localparam int unsigned SUM_W      = $clog2(VCS * DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [    NODE_W-1:0] node_id,
    input  logic         [    TIME_W-1:0] now,
    output logic                          out_valid,
    output logic         [      VC_W-1:0] out_vc,
    output flit_t                         out_flit,
    input  logic                          out_credit_valid,
    input  logic         [      VC_W-1:0] out_credit_vc,
    input  logic                          first_valid,
    input  logic         [VC_INDEX_W-1:0] first_vc,
    input  logic                          first_head,
    input  logic                          first_tail,
    input  logic         [    PORT_W-1:0] first_source,
    input  logic                          second_valid,
    input  logic         [VC_INDEX_W-1:0] second_vc,
    input  logic                          second_head,
    input  logic                          second_tail,
    input  logic         [    PORT_W-1:0] second_source,
    input  logic                          slot_valid,
    input  logic         [VC_INDEX_W-1:0] slot_vc,
    input  logic                          slot_head,
    input  logic         [    PORT_W-1:0] slot_source,
    input  logic         [VC_INDEX_W-1:0] slot_in_vc,
    input  stored_flit_t                  flit,
    output logic                          read_corrected,
    output logic                          read_uncorrected,
    output logic                          read_repaired,
    output logic         [    PORT_W-1:0] read_source,
    output logic         [VC_INDEX_W-1:0] read_vc,
    output logic         [       VCS-1:0] head_free,
    output logic         [       VCS-1:0] has_credit,
    output logic         [     SUM_W-1:0] credit_sum
);

  phk_link_if out_link ();

  assign out_valid = out_link.valid;
  assign out_vc = out_link.vc;
  assign out_flit = out_link.flit;
  assign out_link.credit_valid = out_credit_valid;
  assign out_link.credit_vc = out_credit_vc;

  phk_output_unit #(
      .MESH_X (MESH_X),
      .PORT   (PORT),
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_output (
      .clk             (clk),
      .rst_n           (rst_n),
      .node_id         (node_id),
      .now             (now),
      .out_link        (out_link),
      .first_valid     (first_valid),
      .first_vc        (first_vc),
      .first_head      (first_head),
      .first_tail      (first_tail),
      .first_source    (first_source),
      .second_valid    (second_valid),
      .second_vc       (second_vc),
      .second_head     (second_head),
      .second_tail     (second_tail),
      .second_source   (second_source),
      .slot_valid      (slot_valid),
      .slot_vc         (slot_vc),
      .slot_head       (slot_head),
      .slot_source     (slot_source),
      .slot_in_vc      (slot_in_vc),
      .flit            (flit),
      .read_corrected  (read_corrected),
      .read_uncorrected(read_uncorrected),
      .read_repaired   (read_repaired),
      .read_source     (read_source),
      .read_vc         (read_vc),
      .head_free       (head_free),
      .has_credit      (has_credit),
      .credit_sum      (credit_sum)
  );

endmodule
