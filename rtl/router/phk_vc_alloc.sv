module phk_vc_alloc
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS)
) (
    input logic                          xy_only,
          phk_router_front_if.vc_alloc   front   [NUM_PORTS],
          phk_router_credit_if.vc_alloc  credit  [NUM_PORTS],
          phk_router_request_if.vc_alloc requests
);

  // front state of every input vc
  logic [NUM_PORTS-1:0][VCS-1:0]             front_valid;
  logic [NUM_PORTS-1:0][VCS-1:0]             front_head;
  logic [NUM_PORTS-1:0][VCS-1:0]             active;
  logic [NUM_PORTS-1:0][VCS-1:0][PORT_W-1:0] alloc_port;
  logic [NUM_PORTS-1:0][VCS-1:0]             alloc_escape;

  // output vc state, indexed by output port
  logic [NUM_PORTS-1:0][VCS-1:0]             head_free;
  logic [NUM_PORTS-1:0][VCS-1:0]             has_credit;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_unit
    assign front_valid[port] = front[port].valid;
    assign front_head[port] = front[port].head;
    assign active[port] = front[port].active;
    assign alloc_port[port] = front[port].alloc_port;
    assign alloc_escape[port] = front[port].alloc_escape;
    assign head_free[port] = credit[port].head_free;
    assign has_credit[port] = credit[port].has_credit;
  end

  logic [NUM_PORTS-1:0][VCS-1:0][NUM_PORTS-1:0] adaptive_ports;
  logic [NUM_PORTS-1:0][VCS-1:0][NUM_PORTS-1:0] escape_ports;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    for (genvar vc = 0; vc < VCS; vc++) begin : gen_vc
      phk_route_compute u_route (
          .route         (front[port].route[vc]),
          .xy_only       (xy_only),
          .ordered       (front[port].ordered[vc]),
          .adaptive_ports(adaptive_ports[port][vc]),
          .escape_ports  (escape_ports[port][vc])
      );
    end
  end

  // candidate output vcs: adaptive vc of the class on every productive port,
  // escape vc of the class on the xy port, or the allocated vc of a body flit
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        for (int out = 0; out < NUM_PORTS; out++) begin
          logic [VC_INDEX_W-1:0] adaptive_index;
          logic [VC_INDEX_W-1:0] escape_index;
          logic [VC_INDEX_W-1:0] own_index;
          logic adaptive_ok;
          logic escape_ok;
          logic body_ok;
          adaptive_index = VC_INDEX_W'(vc) & ~VC_INDEX_W'(1);
          escape_index = VC_INDEX_W'(vc) | VC_INDEX_W'(1);
          own_index = alloc_escape[port][vc] ? escape_index : adaptive_index;
          adaptive_ok = adaptive_ports[port][vc][out] && head_free[out][adaptive_index] &&
              !requests.exclude_out[out][adaptive_index];
          escape_ok = escape_ports[port][vc][out] && head_free[out][escape_index] &&
              !requests.exclude_out[out][escape_index];
          body_ok = (alloc_port[port][vc] == PORT_W'(out)) && has_credit[out][own_index] &&
              !requests.exclude_out[out][own_index];

          if (front_head[port][vc] && !active[port][vc]) begin
            requests.request[port][vc][out] = adaptive_ok || escape_ok;
            requests.escape[port][vc][out]  = !adaptive_ok;
          end else begin
            requests.request[port][vc][out] = active[port][vc] && body_ok;
            requests.escape[port][vc][out]  = alloc_escape[port][vc];
          end
          requests.request[port][vc][out] = requests.request[port][vc][out] &&
              front_valid[port][vc] && !requests.exclude_in[port][vc];
        end
      end
    end
  end

endmodule
