module phk_ack_router
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic [NODE_W-1:0] node_id,

    // in_port[PORT_LOCAL] comes from the egress and out_port[PORT_LOCAL] goes to the
    // admission unit
    phk_space_if.rx in_port   [NUM_PORTS],
    phk_space_if.tx out_port  [NUM_PORTS],
    phk_space_if.rx from_admit,
    phk_space_if.tx to_egress
);

  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned X_W = $clog2(MESH_X);
  localparam int unsigned DEST_W = $clog2(NODES);
  localparam int unsigned MSG_W = $bits(space_msg_t);
  localparam int unsigned INPUTS = NUM_PORTS + 1;
  localparam int unsigned OUTPUTS = NUM_PORTS + 1;
  localparam int unsigned ADMIT_INPUT = NUM_PORTS;
  localparam int unsigned EGRESS_OUTPUT = NUM_PORTS;

  logic       [ INPUTS-1:0]             in_valid;
  logic       [ INPUTS-1:0]             in_ready;
  space_msg_t [ INPUTS-1:0]             in_msg;
  logic       [ INPUTS-1:0]             buffer_valid;
  logic       [ INPUTS-1:0]             buffer_pop;
  space_msg_t [ INPUTS-1:0]             buffer_msg;
  logic       [ INPUTS-1:0][PORT_W-1:0] buffer_target;
  logic       [OUTPUTS-1:0]             out_valid;
  logic       [OUTPUTS-1:0]             out_ready;
  space_msg_t [OUTPUTS-1:0]             out_msg;

  // endpoints onto flat arrays
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign in_valid[port]       = in_port[port].valid;
    assign in_msg[port]         = in_port[port].msg;
    assign in_port[port].ready  = in_ready[port];

    assign out_port[port].valid = out_valid[port];
    assign out_port[port].msg   = out_msg[port];
    assign out_ready[port]      = out_port[port].ready;
  end

  assign in_valid[ADMIT_INPUT] = from_admit.valid;
  assign in_msg[ADMIT_INPUT] = from_admit.msg;
  assign from_admit.ready = in_ready[ADMIT_INPUT];

  assign to_egress.valid = out_valid[EGRESS_OUTPUT];
  assign to_egress.msg = out_msg[EGRESS_OUTPUT];
  assign out_ready[EGRESS_OUTPUT] = to_egress.ready;

  // input skid buffers and route
  for (genvar port = 0; port < INPUTS; port++) begin : gen_input
    route_t              route;
    port_e               xy_port;
    logic                for_egress;
    logic   [DEST_W-1:0] dest;

    phk_skid #(
        .WIDTH(MSG_W)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid[port]),
        .in_ready (in_ready[port]),
        .in_data  (in_msg[port]),
        .out_valid(buffer_valid[port]),
        .out_ready(buffer_pop[port]),
        .out_data (buffer_msg[port])
    );

    assign dest = buffer_msg[port].dest[DEST_W-1:0];
    assign route = route_between(NODE_W'(dest), node_id, X_W);
    assign xy_port = route_xy_port(route);

    // requests and returns for this node go to the egress, acknowledgements and grants
    // to the admission unit
    assign for_egress = buffer_msg[port].kind inside {SPACE_REQUEST, SPACE_RETURN};
    assign buffer_target[port] = ((xy_port == PORT_LOCAL) && for_egress) ?
        PORT_W'(EGRESS_OUTPUT) : PORT_W'(xy_port);
  end

  logic       [OUTPUTS-1:0][INPUTS-1:0] request;
  logic       [OUTPUTS-1:0][INPUTS-1:0] grant;
  logic       [OUTPUTS-1:0]             load;
  space_msg_t [OUTPUTS-1:0]             out_next;

  always_comb begin
    for (int out = 0; out < OUTPUTS; out++) begin
      for (int in = 0; in < INPUTS; in++) begin
        request[out][in] = buffer_valid[in] && (buffer_target[in] == PORT_W'(out));
      end
    end
  end

  // output arbitration and registers
  for (genvar out = 0; out < OUTPUTS; out++) begin : gen_output
    assign load[out] = (request[out] != '0) && (!out_valid[out] || out_ready[out]);

    phk_rr_arb #(
        .N(INPUTS)
    ) u_arb (
        .clk   (clk),
        .rst_n (rst_n),
        .req   (request[out]),
        .update(load[out]),
        .grant (grant[out])
    );

    always_comb begin
      out_next[out] = '0;
      for (int in = 0; in < INPUTS; in++) begin
        if (grant[out][in]) begin
          out_next[out] = out_next[out] | buffer_msg[in];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[out] <= 1'b0;
      end else if (load[out]) begin
        out_valid[out] <= 1'b1;
      end else if (out_ready[out]) begin
        out_valid[out] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (load[out]) begin
        out_msg[out] <= out_next[out];
      end
    end
  end

  // every input asks for exactly one output
  always_comb begin
    buffer_pop = '0;
    for (int out = 0; out < OUTPUTS; out++) begin
      if (load[out]) begin
        buffer_pop = buffer_pop | grant[out];
      end
    end
  end

endmodule
