module phk_output_unit_cover #(
    parameter int unsigned VCS        = 8,
    parameter int unsigned VC_INDEX_W = 3,
    parameter int unsigned COUNT_W    = 5,
    parameter int unsigned DEPTH      = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             first_valid,
    input logic [VC_INDEX_W-1:0]            first_vc,
    input logic                             first_head,
    input logic                             second_valid,
    input logic [VC_INDEX_W-1:0]            second_vc,
    input logic                             second_head,
    input logic [       VCS-1:0][COUNT_W-1:0] credits
);

  // odd vcs are escape vcs, and a head may enter one while flits of the last packet remain
  escape_head_behind_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      (first_valid && first_head && first_vc[0] && (credits[first_vc] != COUNT_W'(DEPTH)))
      || (second_valid && second_head && second_vc[0]
          && (credits[second_vc] != COUNT_W'(DEPTH))));

endmodule

bind phk_output_unit phk_output_unit_cover #(
    .VCS       (VCS),
    .VC_INDEX_W(VC_INDEX_W),
    .COUNT_W   (COUNT_W),
    .DEPTH     (DEPTH)
) u_output_unit_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_valid (send.first_valid),
    .first_vc    (send.first_vc),
    .first_head  (send.first_head),
    .second_valid(send.second_valid),
    .second_vc   (send.second_vc),
    .second_head (send.second_head),
    .credits     (credits)
);
