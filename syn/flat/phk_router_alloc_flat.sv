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
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             front_tail,
    input  route_t [  NUM_PORTS-1:0][       VCS-1:0]             front_route,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             front_ordered,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][ AGE_W-1:0] front_level,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][ FIT_W-1:0] front_fit,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             front_active,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][PORT_W-1:0] front_alloc_port,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             front_alloc_escape,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             head_free,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]             has_room,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][ SUM_W-1:0] room,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][ SUM_W-1:0] charge_room,
    output logic   [  NUM_PORTS-1:0]                             first_valid,
    output logic   [  NUM_PORTS-1:0][VC_INDEX_W-1:0]             first_vc,
    output logic   [  NUM_PORTS-1:0][    PORT_W-1:0]             first_port,
    output logic   [  NUM_PORTS-1:0]                             first_escape,
    output logic   [  NUM_PORTS-1:0]                             first_charge,
    output logic   [  NUM_PORTS-1:0]                             second_valid,
    output logic   [  NUM_PORTS-1:0][VC_INDEX_W-1:0]             second_vc,
    output logic   [  NUM_PORTS-1:0][    PORT_W-1:0]             second_port,
    output logic   [  NUM_PORTS-1:0]                             second_escape
);

  phk_front_if #(.CLASSES(CLASSES)) fronts[NUM_PORTS] ();
  phk_room_if #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) vc_state[NUM_PORTS] ();
  phk_grant_if #(.CLASSES(CLASSES)) grants[NUM_PORTS] ();
  phk_request_if #(.CLASSES(CLASSES)) requests ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign fronts[port].valid = front_valid[port];
    assign fronts[port].head = front_head[port];
    assign fronts[port].tail = front_tail[port];
    assign fronts[port].route = front_route[port];
    assign fronts[port].ordered = front_ordered[port];
    assign fronts[port].level = front_level[port];
    assign fronts[port].fit = front_fit[port];
    assign fronts[port].active = front_active[port];
    assign fronts[port].alloc_port = front_alloc_port[port];
    assign fronts[port].alloc_escape = front_alloc_escape[port];

    assign vc_state[port].head_free = head_free[port];
    assign vc_state[port].has_room = has_room[port];
    assign vc_state[port].room = room[port];
    assign vc_state[port].charge_room = charge_room[port];

    assign first_valid[port] = grants[port].first_valid;
    assign first_vc[port] = grants[port].first_vc;
    assign first_port[port] = grants[port].first_port;
    assign first_escape[port] = grants[port].first_escape;
    assign first_charge[port] = grants[port].first_charge;
    assign second_valid[port] = grants[port].second_valid;
    assign second_vc[port] = grants[port].second_vc;
    assign second_port[port] = grants[port].second_port;
    assign second_escape[port] = grants[port].second_escape;
  end

  // The VC allocator has no registers, so it is laid out with the switch allocator that
  // takes its requests in the same cycle.
  phk_vc_alloc #(
      .CLASSES (CLASSES),
      .CHARGE_W(SUM_W)
  ) u_vc_alloc (
      .xy_only (xy_only),
      .fronts  (fronts),
      .vc_state(vc_state),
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
      .fronts      (fronts),
      .vc_state    (vc_state),
      .grants      (grants)
  );

endmodule
