module phk_router_alloc_flat
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS),
    localparam int unsigned SUM_W      = $clog2(VCS * DEPTH + 1)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 xy_only,
    input  logic   [NUM_CLASSES-1:0][  WEIGHT_W-1:0]             class_weight,
    input  logic   [     RATE_W-1:0]                             c0_rate,
    input  logic   [    BURST_W-1:0]                             c0_burst,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             front_valid,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             front_head,
    input  route_t [  NUM_PORTS-1:0][       VCS-1:0]             front_route,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             front_ordered,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][ AGE_W-1:0] front_level,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             active,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][PORT_W-1:0] alloc_port,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             alloc_escape,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             head_free,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             has_credit,
    input  logic   [  NUM_PORTS-1:0][     SUM_W-1:0]             credit_sum,
    output logic   [  NUM_PORTS-1:0]                             first_valid,
    output logic   [  NUM_PORTS-1:0][VC_INDEX_W-1:0]             first_vc,
    output logic   [  NUM_PORTS-1:0][    PORT_W-1:0]             first_port,
    output logic   [  NUM_PORTS-1:0]                             first_escape,
    output logic   [  NUM_PORTS-1:0]                             second_valid,
    output logic   [  NUM_PORTS-1:0][VC_INDEX_W-1:0]             second_vc,
    output logic   [  NUM_PORTS-1:0][    PORT_W-1:0]             second_port,
    output logic   [  NUM_PORTS-1:0]                             second_escape
);

  phk_router_front_if #(.CLASSES(CLASSES)) front[NUM_PORTS] ();
  phk_router_credit_if #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) credit[NUM_PORTS] ();
  phk_router_grant_if #(.CLASSES(CLASSES)) grant[NUM_PORTS] ();
  phk_router_request_if #(.CLASSES(CLASSES)) requests ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign front[port].valid = front_valid[port];
    assign front[port].head = front_head[port];
    assign front[port].route = front_route[port];
    assign front[port].ordered = front_ordered[port];
    assign front[port].level = front_level[port];
    assign front[port].active = active[port];
    assign front[port].alloc_port = alloc_port[port];
    assign front[port].alloc_escape = alloc_escape[port];

    assign credit[port].head_free = head_free[port];
    assign credit[port].has_credit = has_credit[port];
    assign credit[port].credit_sum = credit_sum[port];

    assign first_valid[port] = grant[port].first_valid;
    assign first_vc[port] = grant[port].first_vc;
    assign first_port[port] = grant[port].first_port;
    assign first_escape[port] = grant[port].first_escape;
    assign second_valid[port] = grant[port].second_valid;
    assign second_vc[port] = grant[port].second_vc;
    assign second_port[port] = grant[port].second_port;
    assign second_escape[port] = grant[port].second_escape;
  end

  phk_vc_alloc #(
      .CLASSES(CLASSES)
  ) u_vc_alloc (
      .xy_only (xy_only),
      .front   (front),
      .credit  (credit),
      .requests(requests)
  );

  phk_switch_alloc #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_switch_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .class_weight(class_weight),
      .c0_rate     (c0_rate),
      .c0_burst    (c0_burst),
      .requests    (requests),
      .front       (front),
      .credit      (credit),
      .grant       (grant)
  );

endmodule
