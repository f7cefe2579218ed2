module phk_ack_router_checker
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter int unsigned INPUTS = NUM_PORTS + 1,
    parameter int unsigned OUTPUTS = NUM_PORTS + 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic       [ NODE_W-1:0]             node_id,
    input logic       [ INPUTS-1:0]             in_valid,
    input logic       [ INPUTS-1:0]             in_ready,
    input logic       [OUTPUTS-1:0]             out_valid,
    input logic       [OUTPUTS-1:0]             out_ready,
    input space_msg_t [OUTPUTS-1:0]             out_msg,
    input logic       [ INPUTS-1:0]             buffer_valid,
    input logic       [ INPUTS-1:0]             buffer_pop,
    input logic       [ INPUTS-1:0][PORT_W-1:0] buffer_target,
    input logic       [OUTPUTS-1:0]             load,
    input logic       [OUTPUTS-1:0][INPUTS-1:0] grant
);

  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned X_W = $clog2(MESH_X);
  localparam int unsigned DEST_W = $clog2(NODES);
  localparam int unsigned ADMIT_OUTPUT = int'(PORT_LOCAL);
  localparam int unsigned EGRESS_OUTPUT = NUM_PORTS;

  // messages held inside, from the port handshakes alone
  int held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + $countones(in_valid & in_ready) - $countones(out_valid & out_ready);
    end
  end

  // Each input skid holds one or two messages while it shows one, each output register one.
  assert property (@(posedge clk) disable iff (!rst_n) held >= $countones(
      buffer_valid
  ) + $countones(
      out_valid
  ))
  else $error("phk_ack_router: message duplicated");

  assert property (@(posedge clk) disable iff (!rst_n) held <= 2 * $countones(
      buffer_valid
  ) + $countones(
      out_valid
  ))
  else $error("phk_ack_router: message lost");

  // buffers to output registers
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      buffer_pop
  ) == $countones(
      load
  ))
  else $error("phk_ack_router: messages taken from the buffers and loaded differ in number");

  for (genvar out = 0; out < OUTPUTS; out++) begin : gen_load
    assert property (@(posedge clk) disable iff (!rst_n) load[out] |-> $onehot(grant[out]))
    else $error("phk_ack_router: output %0d loaded without exactly one grant", out);

    for (genvar in = 0; in < INPUTS; in++) begin : gen_grant
      assert property (@(posedge clk) disable iff (!rst_n)
          load[out] && grant[out][in] |-> buffer_valid[in] && buffer_pop[in] &&
          buffer_target[in] == PORT_W'(out))
      else $error("phk_ack_router: output %0d took input %0d off its route", out, in);
    end
  end

  for (genvar port = 0; port < OUTPUTS; port++) begin : gen_port
    route_t route;
    port_e  xy_port;

    assign route = route_between(NODE_W'(out_msg[port].dest[DEST_W-1:0]), node_id, X_W);
    assign xy_port = route_xy_port(route);

    // output handshake
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[port] && !out_ready[port] |=> out_valid[port] && $stable(
        out_msg[port]
    ))
    else $error("phk_ack_router: output withdrawn before it was taken");

    // dimension order, then kind at this node
    if (port == ADMIT_OUTPUT) begin : gen_admit
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[port] |-> xy_port == PORT_LOCAL &&
          out_msg[port].kind inside {SPACE_ACK, SPACE_GRANT, SPACE_RECALL})
      else $error("phk_ack_router: message for another node or the egress sent to admission");
    end else if (port == EGRESS_OUTPUT) begin : gen_egress
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[port] |-> xy_port == PORT_LOCAL &&
          out_msg[port].kind inside {SPACE_REQUEST, SPACE_RETURN})
      else $error("phk_ack_router: message for another node or admission sent to the egress");
    end else begin : gen_link
      assert property (@(posedge clk) disable iff (!rst_n)
          out_valid[port] |-> xy_port == port_e'(port))
      else $error("phk_ack_router: message left on a port off its XY path");
    end
  end

  // Round robin serves a waiting input before any other input twice, so at most
  // INPUTS - 1 messages pass it on its output.
  for (genvar in = 0; in < INPUTS; in++) begin : gen_fair
    int passed;

    always_ff @(posedge clk) begin
      if (!rst_n || !buffer_valid[in] || buffer_pop[in]) begin
        passed <= 0;
      end else if (load[buffer_target[in]]) begin
        passed <= passed + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) passed <= INPUTS - 1)
    else $error("phk_ack_router: input %0d passed over %0d times on its output", in, passed);
  end

endmodule

bind phk_ack_router phk_ack_router_checker #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_ack_router_checker (
    .clk(clk),
    .rst_n(rst_n),
    .node_id(node_id),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_msg(out_msg),
    .buffer_valid(buffer_valid),
    .buffer_pop(buffer_pop),
    .buffer_target(buffer_target),
    .load(load),
    .grant(grant)
);
