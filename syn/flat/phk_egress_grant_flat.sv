module phk_egress_grant_flat
  import phk_pkg::*;
#(
    parameter  int unsigned NODES    = 16,
    localparam int unsigned SOURCE_W = $clog2(NODES)
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic       [     NODE_W-1:0]               node_id,
    input  logic       [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    input  logic                                       space_in_valid,
    input  space_msg_t                                 space_in_msg,
    output logic                                       space_in_ready,
    output logic                                       grant_valid,
    output space_msg_t                                 grant_msg,
    input  logic                                       grant_taken,
    output logic                                       wanted,
    output logic       [   SOURCE_W-1:0]               chosen_source,
    input  logic                                       wanted_sent,
    input  logic       [   SOURCE_W-1:0]               wanted_source,
    output logic                                       protocol_valid,
    output logic       [   DETAIL_W-1:0]               protocol_detail
);

  phk_space_if space_in ();

  assign space_in.valid = space_in_valid;
  assign space_in.msg   = space_in_msg;
  assign space_in_ready = space_in.ready;

  phk_egress_grant #(
      .NODES(NODES)
  ) u_grant (
      .clk            (clk),
      .rst_n          (rst_n),
      .node_id        (node_id),
      .class_weight   (class_weight),
      .space_in       (space_in),
      .grant_valid    (grant_valid),
      .grant_msg      (grant_msg),
      .grant_taken    (grant_taken),
      .wanted         (wanted),
      .chosen_source  (chosen_source),
      .wanted_sent    (wanted_sent),
      .wanted_source  (wanted_source),
      .protocol_valid (protocol_valid),
      .protocol_detail(protocol_detail)
  );

endmodule
