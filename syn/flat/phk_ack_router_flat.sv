module phk_ack_router_flat
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic       [   NODE_W-1:0] node_id,
    input  logic       [NUM_PORTS-1:0] in_valid,
    input  space_msg_t [NUM_PORTS-1:0] in_msg,
    output logic       [NUM_PORTS-1:0] in_ready,
    output logic       [NUM_PORTS-1:0] out_valid,
    output space_msg_t [NUM_PORTS-1:0] out_msg,
    input  logic       [NUM_PORTS-1:0] out_ready,
    input  logic                       from_admit_valid,
    input  space_msg_t                 from_admit_msg,
    output logic                       from_admit_ready,
    output logic                       to_egress_valid,
    output space_msg_t                 to_egress_msg,
    input  logic                       to_egress_ready
);

  phk_space_if in_port[NUM_PORTS] ();
  phk_space_if out_port[NUM_PORTS] ();
  phk_space_if from_admit ();
  phk_space_if to_egress ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign in_port[port].valid = in_valid[port];
    assign in_port[port].msg = in_msg[port];
    assign in_ready[port] = in_port[port].ready;

    assign out_valid[port] = out_port[port].valid;
    assign out_msg[port] = out_port[port].msg;
    assign out_port[port].ready = out_ready[port];
  end

  assign from_admit.valid = from_admit_valid;
  assign from_admit.msg = from_admit_msg;
  assign from_admit_ready = from_admit.ready;

  assign to_egress_valid = to_egress.valid;
  assign to_egress_msg = to_egress.msg;
  assign to_egress.ready = to_egress_ready;

  phk_ack_router #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_ack_router (
      .clk       (clk),
      .rst_n     (rst_n),
      .node_id   (node_id),
      .in_port   (in_port),
      .out_port  (out_port),
      .from_admit(from_admit),
      .to_egress (to_egress)
  );

endmodule
