interface phk_router_credit_if
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES,
    parameter int unsigned DEPTH   = VC_DEPTH
);

  localparam int unsigned VCS = 2 * CLASSES;
  localparam int unsigned SUM_W = $clog2(VCS * DEPTH + 1);

  // output vc availability
  logic [  VCS-1:0] head_free;
  logic [  VCS-1:0] has_credit;

  // free credits summed over the port, registered
  logic [SUM_W-1:0] credit_sum;

  modport unit(output head_free, output has_credit, output credit_sum);

  modport vc_alloc(input head_free, input has_credit);

  modport switch_alloc(input credit_sum);
endinterface
