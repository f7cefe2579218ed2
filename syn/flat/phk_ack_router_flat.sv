module phk_ack_router_flat
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic     [   NODE_W-1:0] node_id,
    input  logic     [NUM_PORTS-1:0] in_valid,
    input  ack_msg_t [NUM_PORTS-1:0] in_msg,
    output logic     [NUM_PORTS-1:0] in_ready,
    output logic     [NUM_PORTS-1:0] out_valid,
    output ack_msg_t [NUM_PORTS-1:0] out_msg,
    input  logic     [NUM_PORTS-1:0] out_ready
);

  phk_ack_if in_port[NUM_PORTS] ();
  phk_ack_if out_port[NUM_PORTS] ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign in_port[port].valid = in_valid[port];
    assign in_port[port].msg = in_msg[port];
    assign in_ready[port] = in_port[port].ready;

    assign out_valid[port] = out_port[port].valid;
    assign out_msg[port] = out_port[port].msg;
    assign out_port[port].ready = out_ready[port];
  end

  phk_ack_router #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_ack_router (
      .clk     (clk),
      .rst_n   (rst_n),
      .node_id (node_id),
      .in_port (in_port),
      .out_port(out_port)
  );

endmodule
