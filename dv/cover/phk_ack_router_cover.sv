module phk_ack_router_cover
  import phk_pkg::*;
#(
    localparam int unsigned ENDS = NUM_PORTS + 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      admit_valid,
    input space_kind_e               admit_kind,
    input logic                      egress_valid,
    input space_kind_e               egress_kind,
    input logic [ENDS-1:0][ENDS-1:0] request
);

  logic contended;

  always_comb begin
    contended = 1'b0;
    for (int out = 0; out < ENDS; out++) begin
      if ($countones(request[out]) > 1) contended = 1'b1;
    end
  end

  // every kind delivered at its endpoint
  ack_to_admit :
  cover property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_kind == SPACE_ACK);

  grant_to_admit :
  cover property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_kind == SPACE_GRANT);

  recall_to_admit :
  cover property (@(posedge clk) disable iff (!rst_n) admit_valid && admit_kind == SPACE_RECALL);

  request_to_egress :
  cover property (@(posedge clk) disable iff (!rst_n)
      egress_valid && egress_kind == SPACE_REQUEST);

  return_to_egress :
  cover property (@(posedge clk) disable iff (!rst_n)
      egress_valid && egress_kind == SPACE_RETURN);

  // two inputs asking for one output
  output_contended :
  cover property (@(posedge clk) disable iff (!rst_n) contended);

endmodule

bind phk_ack_router phk_ack_router_cover u_ack_router_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .admit_valid (out_valid[phk_pkg::PORT_LOCAL] && out_ready[phk_pkg::PORT_LOCAL]),
    .admit_kind  (out_msg[phk_pkg::PORT_LOCAL].kind),
    .egress_valid(out_valid[EGRESS_OUTPUT] && out_ready[EGRESS_OUTPUT]),
    .egress_kind (out_msg[EGRESS_OUTPUT].kind),
    .request     (request)
);
