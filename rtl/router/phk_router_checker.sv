module phk_router_checker
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_PORTS-1:0]                 first_valid,
    input logic [NUM_PORTS-1:0][VC_INDEX_W-1:0] first_vc,
    input logic [NUM_PORTS-1:0][    PORT_W-1:0] first_port,
    input logic [NUM_PORTS-1:0]                 second_valid,
    input logic [NUM_PORTS-1:0][VC_INDEX_W-1:0] second_vc,
    input logic [NUM_PORTS-1:0][    PORT_W-1:0] second_port,
    input logic [NUM_PORTS-1:0][       VCS-1:0] exclude_in,
    input logic [NUM_PORTS-1:0][       VCS-1:0] exclude_out,
    input logic [NUM_PORTS-1:0]                 first_out_valid,
    input logic [NUM_PORTS-1:0][VC_INDEX_W-1:0] first_out_vc,
    input logic [NUM_PORTS-1:0]                 second_out_valid,
    input logic [NUM_PORTS-1:0][VC_INDEX_W-1:0] second_out_vc
);

  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] first_to;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] second_to;

  always_comb begin
    for (int out = 0; out < NUM_PORTS; out++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        first_to[out][port]  = first_valid[port] && (first_port[port] == PORT_W'(out));
        second_to[out][port] = second_valid[port] && (second_port[port] == PORT_W'(out));
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_input
    // the cycle before must be out of reset too, because a reset of one edge leaves $past
    // with the value from before it
    one_accept_per_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        second_valid[port] && $past(rst_n) |-> !$past(first_valid[port]));

    first_port_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_valid[port] |-> first_port[port] < PORT_W'(NUM_PORTS));

    // overlapped iterations never share an input vc
    overlap_input_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(first_valid[port] && second_valid[port] && first_vc[port] == second_vc[port]));

    first_skips_excluded_input :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_valid[port] |-> !exclude_in[port][first_vc[port]]);
  end

  for (genvar out = 0; out < NUM_PORTS; out++) begin : gen_output
    one_grant_first :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first_to[out]));

    one_grant_second :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(second_to[out]));

    one_grant_per_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        second_out_valid[out] && $past(rst_n) |-> !$past(first_out_valid[out]));

    // overlapped iterations never share an output vc or its credits
    overlap_output_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(first_out_valid[out] && second_out_valid[out] &&
          first_out_vc[out] == second_out_vc[out]));

    first_skips_excluded_output :
    assert property (@(posedge clk) disable iff (!rst_n)
        first_out_valid[out] |-> !exclude_out[out][first_out_vc[out]]);
  end

endmodule

bind phk_router phk_router_checker #(
    .CLASSES(CLASSES)
) u_router_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .first_valid     (first_valid),
    .first_vc        (first_vc),
    .first_port      (first_port),
    .second_valid    (second_valid),
    .second_vc       (second_vc),
    .second_port     (second_port),
    .exclude_in      (requests.exclude_in),
    .exclude_out     (requests.exclude_out),
    .first_out_valid ({send[4].first_valid, send[3].first_valid, send[2].first_valid,
                       send[1].first_valid, send[0].first_valid}),
    .first_out_vc    ({send[4].first_vc, send[3].first_vc, send[2].first_vc, send[1].first_vc,
                       send[0].first_vc}),
    .second_out_valid({send[4].second_valid, send[3].second_valid, send[2].second_valid,
                       send[1].second_valid, send[0].second_valid}),
    .second_out_vc   ({send[4].second_vc, send[3].second_vc, send[2].second_vc, send[1].second_vc,
                       send[0].second_vc})
);
