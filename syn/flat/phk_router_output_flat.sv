module phk_router_output_flat
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X     = 8,
    parameter  int unsigned PORT       = int'(PORT_EAST),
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
    input  logic                          fair_on,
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
    input  logic                          slot_top,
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

  phk_router_send_if #(.CLASSES(CLASSES)) send ();
  phk_router_slot_if #(.CLASSES(CLASSES)) slot ();
  phk_router_credit_if #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) credit ();

  assign send.first_valid = first_valid;
  assign send.first_vc = first_vc;
  assign send.first_head = first_head;
  assign send.first_tail = first_tail;
  assign send.first_source = first_source;
  assign send.second_valid = second_valid;
  assign send.second_vc = second_vc;
  assign send.second_head = second_head;
  assign send.second_tail = second_tail;
  assign send.second_source = second_source;

  assign slot.valid = slot_valid;
  assign slot.vc = slot_vc;
  assign slot.head = slot_head;
  assign slot.top = slot_top;
  assign slot.source = slot_source;
  assign slot.in_vc = slot_in_vc;
  assign slot.flit = flit;
  assign read_corrected = slot.read_corrected;
  assign read_uncorrected = slot.read_uncorrected;
  assign read_repaired = slot.read_repaired;
  assign read_source = slot.read_source;
  assign read_vc = slot.read_vc;

  assign head_free = credit.head_free;
  assign has_credit = credit.has_credit;
  assign credit_sum = credit.credit_sum;

  phk_output_unit #(
      .MESH_X (MESH_X),
      .PORT   (PORT),
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_output (
      .clk     (clk),
      .rst_n   (rst_n),
      .node_id (node_id),
      .now     (now),
      .fair_on (fair_on),
      .out_link(out_link),
      .send    (send),
      .slot    (slot),
      .credit  (credit)
  );

endmodule
