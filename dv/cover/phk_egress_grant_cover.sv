module phk_egress_grant_cover
  import phk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   grant_fire,
    input logic                   recall_fire,
    input logic                   return_accept,
    input logic                   return_same,
    input logic                   unexpected,
    input logic                   wanted,
    input logic                   wanted_sent,
    input logic                   refill,
    input logic                   refill_jump,
    input logic                   choose,
    input logic                   funded_any,
    input logic [NUM_CLASSES-1:0] summary_any
);

  // messages sent and taken
  grant_sent :
  cover property (@(posedge clk) disable iff (!rst_n) grant_fire);

  recall_sent :
  cover property (@(posedge clk) disable iff (!rst_n) recall_fire);

  return_taken :
  cover property (@(posedge clk) disable iff (!rst_n) return_accept);

  return_meets_own_grant :
  cover property (@(posedge clk) disable iff (!rst_n) grant_fire && return_same);

  unexpected_message :
  cover property (@(posedge clk) disable iff (!rst_n) unexpected);

  // chosen request waiting for the pool
  chosen_waits_for_pool :
  cover property (@(posedge clk) disable iff (!rst_n) wanted);

  wanted_ack_while_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) wanted && wanted_sent);

  // class choice
  classes_compete :
  cover property (@(posedge clk) disable iff (!rst_n) choose && $countones(summary_any) > 1);

  quota_refill_jump :
  cover property (@(posedge clk) disable iff (!rst_n) refill && refill_jump);

  unweighted_class_chosen :
  cover property (@(posedge clk) disable iff (!rst_n) choose && !funded_any);

endmodule

bind phk_egress_grant phk_egress_grant_cover u_grant_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .grant_fire   (grant_fire),
    .recall_fire  (recall_fire),
    .return_accept(return_accept),
    .return_same  (return_same),
    .unexpected   (unexpected),
    .wanted       (wanted),
    .wanted_sent  (wanted_sent),
    .refill       (refill),
    .refill_jump  (refill_jump),
    .choose       (choose),
    .funded_any   (funded != '0),
    .summary_any  (summary_any_q)
);
