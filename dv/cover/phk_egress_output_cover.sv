module phk_egress_output_cover (
    input logic clk,
    input logic rst_n,
    input logic enter,
    input logic leave,
    input logic stall_hit,
    input logic enabled,
    input logic discarding,
    input logic load_closing,
    input logic transfer,
    input logic closing,
    input logic out_last
);

  // discard entry, one criterion each
  enter_on_stall :
  cover property (@(posedge clk) disable iff (!rst_n) enter && stall_hit);

  enter_on_disable :
  cover property (@(posedge clk) disable iff (!rst_n) enter && !enabled);

  // discard exit and the frame that was cut
  leave_discard :
  cover property (@(posedge clk) disable iff (!rst_n) leave);

  closing_beat :
  cover property (@(posedge clk) disable iff (!rst_n) load_closing);

  held_last_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      discarding && transfer && out_last && !closing);

endmodule

bind phk_egress_output phk_egress_output_cover u_output_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .enter       (enter),
    .leave       (leave),
    .stall_hit   (stall_hit),
    .enabled     (enabled),
    .discarding  (discard_q),
    .load_closing(load_closing),
    .transfer    (transfer),
    .closing     (closing_q),
    .out_last    (out_q.last)
);
