module phk_switch_arb_cover
  import phk_pkg::*;
#(
    parameter int unsigned CLASSES = NUM_CLASSES
) (
    input logic               clk,
    input logic               rst_n,
    input logic               accepted,
    input logic               tier_one,
    input logic               in_profile,
    input logic               refill,
    input logic [CLASSES-1:0] classes,
    input logic [CLASSES-1:0] pick,
    input logic               second_accepted
);

  // class tiers deciding a first-iteration grant
  class0_in_profile :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && tier_one);

  class0_beyond_profile :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && !in_profile && pick[0]);

  weighted_among_classes :
  cover property (@(posedge clk) disable iff (!rst_n)
      accepted && !tier_one && !refill && $countones(classes) > 1);

  weights_refilled :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && refill);

  second_iteration_grant :
  cover property (@(posedge clk) disable iff (!rst_n) second_accepted);

endmodule

bind phk_switch_arb phk_switch_arb_cover #(
    .CLASSES(CLASSES)
) u_switch_arb_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .accepted       (first_accepted && (first_pick != '0)),
    .tier_one       (first_tier_one),
    .in_profile     (in_profile_q),
    .refill         (first_refill),
    .classes        (first_classes),
    .pick           (first_pick),
    .second_accepted(second_accepted && (second_pick != '0))
);
