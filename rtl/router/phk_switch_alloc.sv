module phk_switch_alloc
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES = NUM_CLASSES,
    parameter  int unsigned DEPTH   = VC_DEPTH,
    localparam int unsigned VCS     = 2 * CLASSES,
    localparam int unsigned SUM_W   = $clog2(VCS * DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    input logic [RATE_W-1:0] c0_rate,
    input logic [BURST_W-1:0] c0_burst,
    phk_router_request_if.switch_alloc requests,
    phk_router_front_if.switch_alloc front[NUM_PORTS],
    phk_router_credit_if.switch_alloc credit[NUM_PORTS],
    phk_router_grant_if.alloc grant[NUM_PORTS]
);

  // front levels and credit sums by port
  logic [NUM_PORTS-1:0][   VCS-1:0][AGE_W-1:0] level;
  logic [NUM_PORTS-1:0][ SUM_W-1:0]            credit_sum;

  // first iteration of the next slot, indexed by input port
  logic [NUM_PORTS-1:0]                        first_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0]            first_port;

  // second iteration of the current slot
  logic [NUM_PORTS-1:0]                        second_valid;
  logic [NUM_PORTS-1:0][PORT_W-1:0]            second_port;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_unit
    assign level[port] = front[port].level;
    assign credit_sum[port] = credit[port].credit_sum;
    assign grant[port].first_valid = first_valid[port];
    assign grant[port].first_port = first_port[port];
    assign grant[port].second_valid = second_valid[port];
    assign grant[port].second_port = second_port[port];
  end

  logic [NUM_PORTS-1:0][        VCS-1:0][  NUM_PORTS-1:0] request_q;
  logic [NUM_PORTS-1:0][        VCS-1:0][  NUM_PORTS-1:0] escape_q;
  logic [NUM_PORTS-1:0]                                   in_matched_q;
  logic [NUM_PORTS-1:0]                                   out_matched_q;
  logic [NUM_PORTS-1:0][        VCS-1:0][  NUM_PORTS-1:0] second_request;

  // age order between the vcs of one class, shared by every output port
  logic [  CLASSES-1:0][2*NUM_PORTS-1:0][2*NUM_PORTS-1:0] older;
  logic [  CLASSES-1:0][2*NUM_PORTS-1:0][2*NUM_PORTS-1:0] same_age;

  // requests and grants seen from the output side
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0][        VCS-1:0] first_out_request;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0][        VCS-1:0] second_out_request;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0][        VCS-1:0] first_grant;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0][        VCS-1:0] second_grant;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0][        VCS-1:0] first_in_grant;
  logic [NUM_PORTS-1:0][  NUM_PORTS-1:0][        VCS-1:0] second_in_grant;
  logic [NUM_PORTS-1:0]                                   first_accepted;
  logic [NUM_PORTS-1:0]                                   second_accepted;

  // second iteration works from the registered first-iteration requests, so
  // everything it can take is known at the start of the cycle
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        for (int out = 0; out < NUM_PORTS; out++) begin
          second_request[port][vc][out] = request_q[port][vc][out] && !in_matched_q[port] &&
              !out_matched_q[out];
        end
      end
    end
  end

  // the first iteration of the next slot runs in this same cycle, so every input vc and
  // output vc that this second iteration can still take is withheld from it
  always_comb begin
    requests.exclude_in  = '0;
    requests.exclude_out = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        requests.exclude_in[port][vc] = second_request[port][vc] != '0;
        for (int out = 0; out < NUM_PORTS; out++) begin
          if (second_request[port][vc][out]) begin
            requests.exclude_out[out][(vc&~1)|int'(escape_q[port][vc][out])] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int out = 0; out < NUM_PORTS; out++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < VCS; vc++) begin
          first_out_request[out][port][vc]  = requests.request[port][vc][out];
          second_out_request[out][port][vc] = second_request[port][vc][out];
        end
      end
    end
  end

  // each pair of levels is compared once, and the reverse order is taken from that result
  always_comb begin
    older = '0;
    same_age = '0;
    for (int cls = 0; cls < CLASSES; cls++) begin
      for (int first = 0; first < 2 * NUM_PORTS; first++) begin
        same_age[cls][first][first] = 1'b1;
        for (int second = first + 1; second < 2 * NUM_PORTS; second++) begin
          logic [AGE_W-1:0] first_level;
          logic [AGE_W-1:0] second_level;
          first_level = level[first/2][2*cls+first%2];
          second_level = level[second/2][2*cls+second%2];
          older[cls][first][second] = first_level > second_level;
          same_age[cls][first][second] = first_level == second_level;
          same_age[cls][second][first] = same_age[cls][first][second];
          older[cls][second][first] = !older[cls][first][second] && !same_age[cls][first][second];
        end
      end
    end
  end

  // grant per output port
  for (genvar out = 0; out < NUM_PORTS; out++) begin : gen_output
    phk_switch_arb #(
        .CLASSES(CLASSES)
    ) u_arb (
        .clk            (clk),
        .rst_n          (rst_n),
        .class_weight   (class_weight),
        .c0_rate        (c0_rate),
        .c0_burst       (c0_burst),
        .first_request  (first_out_request[out]),
        .second_request (second_out_request[out]),
        .older          (older),
        .same_age       (same_age),
        .first_accepted (first_accepted[out]),
        .second_accepted(second_accepted[out]),
        .first_grant    (first_grant[out]),
        .second_grant   (second_grant[out])
    );
  end

  // accept per input port
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int out = 0; out < NUM_PORTS; out++) begin
        first_in_grant[port][out]  = first_grant[out][port];
        second_in_grant[port][out] = second_grant[out][port];
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_input
    phk_switch_accept #(
        .CLASSES(CLASSES),
        .DEPTH  (DEPTH)
    ) u_first_accept (
        .clk       (clk),
        .rst_n     (rst_n),
        .grant     (first_in_grant[port]),
        .escape    (requests.escape[port]),
        .credit_sum(credit_sum),
        .valid     (first_valid[port]),
        .vc        (grant[port].first_vc),
        .out_port  (first_port[port]),
        .out_escape(grant[port].first_escape)
    );

    phk_switch_accept #(
        .CLASSES(CLASSES),
        .DEPTH  (DEPTH)
    ) u_second_accept (
        .clk       (clk),
        .rst_n     (rst_n),
        .grant     (second_in_grant[port]),
        .escape    (escape_q[port]),
        .credit_sum(credit_sum),
        .valid     (second_valid[port]),
        .vc        (grant[port].second_vc),
        .out_port  (second_port[port]),
        .out_escape(grant[port].second_escape)
    );
  end

  always_comb begin
    first_accepted  = '0;
    second_accepted = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (first_valid[port]) first_accepted[first_port[port]] = 1'b1;
      if (second_valid[port]) second_accepted[second_port[port]] = 1'b1;
    end
  end

  // first iteration results for the second iteration of the same slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= '0;
      escape_q <= '0;
      in_matched_q <= '0;
      out_matched_q <= '0;
    end else begin
      request_q <= requests.request;
      escape_q <= requests.escape;
      in_matched_q <= first_valid;
      out_matched_q <= first_accepted;
    end
  end

endmodule
