module phk_switch_accept_cover
  import phk_pkg::*;
#(
    parameter int unsigned SUM_W = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                valid,
    input logic [NUM_PORTS-1:0]                granted_ports,
    input logic [NUM_PORTS-1:0][    SUM_W-1:0] credit_sum,
    input logic [   PORT_W-1:0]                out_port
);

  logic unequal;
  logic lower_lost;

  // two productive ports granted, and the port with fewer free credits given up
  always_comb begin
    unequal    = 1'b0;
    lower_lost = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (granted_ports[port] && (PORT_W'(port) != out_port)) begin
        unequal = unequal || (credit_sum[port] != credit_sum[out_port]);
        lower_lost = lower_lost || (PORT_W'(port) < out_port);
      end
    end
  end

  two_ports_granted :
  cover property (@(posedge clk) disable iff (!rst_n) valid && $countones(granted_ports) > 1);

  more_credits_chosen :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && $countones(granted_ports) > 1 && unequal && lower_lost);

endmodule

bind phk_switch_accept phk_switch_accept_cover #(
    .SUM_W(SUM_W)
) u_switch_accept_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (valid),
    .granted_ports(granted_ports),
    .credit_sum   (credit_sum),
    .out_port     (out_port)
);
