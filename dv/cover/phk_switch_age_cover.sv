module phk_switch_age_cover #(
    parameter int unsigned N = 10
) (
    input logic                clk,
    input logic                rst_n,
    input logic                update,
    input logic [N-1:0]        req,
    input logic [N-1:0][N-1:0] older,
    input logic [N-1:0][N-1:0] same_age,
    input logic [N-1:0]        grant
);

  logic by_age;
  logic by_turn;

  // a grant over another requester, won on age or on the round robin among equal ages
  always_comb begin
    by_age  = 1'b0;
    by_turn = 1'b0;
    for (int winner = 0; winner < N; winner++) begin
      for (int loser = 0; loser < N; loser++) begin
        if (winner != loser && grant[winner] && req[loser]) begin
          by_age  = by_age || older[winner][loser];
          by_turn = by_turn || same_age[winner][loser];
        end
      end
    end
  end

  oldest_wins :
  cover property (@(posedge clk) disable iff (!rst_n) update && by_age);

  equal_age_round_robin :
  cover property (@(posedge clk) disable iff (!rst_n) update && by_turn);

endmodule

bind phk_switch_age phk_switch_age_cover #(
    .N(N)
) u_switch_age_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .update  (update),
    .req     (req),
    .older   (older),
    .same_age(same_age),
    .grant   (grant)
);
