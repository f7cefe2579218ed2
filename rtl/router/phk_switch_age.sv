module phk_switch_age #(
    parameter int unsigned N = 10
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [N-1:0]        req,
    input  logic [N-1:0][N-1:0] older,
    input  logic [N-1:0][N-1:0] same_age,
    input  logic                update,
    output logic [N-1:0]        grant
);

  localparam logic [N-1:0] ONE = 1;

  logic [N-1:0]        ahead_q;
  logic [N-1:0][N-1:0] beats;
  logic [N-1:0]        blocked;

  // Requester i beats j when it is older, or as old and ahead of the round robin
  // pointer, or tied on both with the lower index. Only the pairs with i < j are
  // worked out, and the reverse order is their inverse. This relies on older and
  // same_age coming from one comparison per pair, as the switch allocator builds them.
  always_comb begin
    beats = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        beats[i][j] = older[i][j] || (same_age[i][j] && (ahead_q[i] || !ahead_q[j]));
        beats[j][i] = !beats[i][j];
      end
    end
  end

  // the age comparisons come in precomputed, so the grant is two gate levels past the requests
  always_comb begin
    for (int j = 0; j < N; j++) begin
      blocked[j] = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (i != j) blocked[j] = blocked[j] || (req[i] && beats[i][j]);
      end
      grant[j] = req[j] && !blocked[j];
    end
  end

  // Reset as if the last requester had just won. That order is the same as all ones, and
  // it leaves bit 0 clear for good, so synthesis drops its flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (update && (req != '0)) begin
      ahead_q <= ~(grant | (grant - ONE));
    end
  end

endmodule
