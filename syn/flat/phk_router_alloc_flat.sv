module phk_router_alloc_flat
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS),
    localparam int unsigned SUM_W      = $clog2(VCS * DEPTH + 1)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              xy_only,
    input  logic   [NUM_CLASSES-1:0][  WEIGHT_W-1:0]          class_weight,
    input  logic   [     RATE_W-1:0]                          c0_rate,
    input  logic   [    BURST_W-1:0]                          c0_burst,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]          front_valid,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]          front_head,
    input  route_t [  NUM_PORTS-1:0][       VCS-1:0]          front_route,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]          front_ordered,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][AGE_W-1:0] front_level,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]          active,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0][PORT_W-1:0] alloc_port,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]          alloc_escape,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]          head_free,
    input  logic   [  NUM_PORTS-1:0][       VCS-1:0]          has_credit,
    input  logic   [  NUM_PORTS-1:0][     SUM_W-1:0]          credit_sum,
    output logic   [  NUM_PORTS-1:0]                          first_valid,
    output logic   [  NUM_PORTS-1:0][VC_INDEX_W-1:0]          first_vc,
    output logic   [  NUM_PORTS-1:0][    PORT_W-1:0]          first_port,
    output logic   [  NUM_PORTS-1:0]                          first_escape,
    output logic   [  NUM_PORTS-1:0]                          second_valid,
    output logic   [  NUM_PORTS-1:0][VC_INDEX_W-1:0]          second_vc,
    output logic   [  NUM_PORTS-1:0][    PORT_W-1:0]          second_port,
    output logic   [  NUM_PORTS-1:0]                          second_escape
);

  logic [NUM_PORTS-1:0][VCS-1:0][NUM_PORTS-1:0] request;
  logic [NUM_PORTS-1:0][VCS-1:0][NUM_PORTS-1:0] escape;
  logic [NUM_PORTS-1:0][VCS-1:0] exclude_in;
  logic [NUM_PORTS-1:0][VCS-1:0] exclude_out;

  phk_vc_alloc #(
      .CLASSES(CLASSES)
  ) u_vc_alloc (
      .xy_only      (xy_only),
      .front_valid  (front_valid),
      .front_head   (front_head),
      .front_route  (front_route),
      .front_ordered(front_ordered),
      .active       (active),
      .alloc_port   (alloc_port),
      .alloc_escape (alloc_escape),
      .head_free    (head_free),
      .has_credit   (has_credit),
      .exclude_in   (exclude_in),
      .exclude_out  (exclude_out),
      .request      (request),
      .escape       (escape)
  );

  phk_switch_alloc #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_switch_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .class_weight (class_weight),
      .c0_rate      (c0_rate),
      .c0_burst     (c0_burst),
      .request      (request),
      .escape       (escape),
      .level        (front_level),
      .credit_sum   (credit_sum),
      .first_valid  (first_valid),
      .first_vc     (first_vc),
      .first_port   (first_port),
      .first_escape (first_escape),
      .second_valid (second_valid),
      .second_vc    (second_vc),
      .second_port  (second_port),
      .second_escape(second_escape),
      .exclude_in   (exclude_in),
      .exclude_out  (exclude_out)
  );

endmodule
