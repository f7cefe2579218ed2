// Each count steps through the 1,024 states of a shift register with the feedback of
// x^10 + x^7 + 1, and the all-zero state is put in after 10'h200, so a count wraps as a binary
// one does and zero is the all-zero state.
//
// The reset reaches the counts only through the up, down and hold selects. The hierarchy is
// kept because synthesis then maps most bits to one and-or gate of the selects, while flat in
// the admission unit the same counts took about 1,800 cells more.
(* keep_hierarchy *)
module phk_admit_drain #(
    parameter int unsigned NODES = 64,
    parameter int unsigned WIDTH = 10
) (
    input  logic                        clk,
    input  logic [NODES-1:0]            up,
    input  logic [NODES-1:0]            down,
    input  logic [NODES-1:0]            hold,
    output logic [NODES-1:0][WIDTH-1:0] count
);

  if (WIDTH != 10) begin : gen_width_check
    $error("phk_admit_drain: the count sequence is written for 10 bits");
  end

  function automatic logic [WIDTH-1:0] count_up(logic [WIDTH-1:0] value);
    return {value[8:0], value[9] ^ value[6] ^ (value[8:0] == '0)};
  endfunction

  function automatic logic [WIDTH-1:0] count_down(logic [WIDTH-1:0] value);
    return {value[0] ^ value[7] ^ (value[9:1] == '0), value[9:1]};
  endfunction

  always_ff @(posedge clk) begin
    for (int node = 0; node < NODES; node++) begin
      count[node] <= ({WIDTH{up[node]}} & count_up(count[node]))
          | ({WIDTH{down[node]}} & count_down(count[node]))
          | ({WIDTH{hold[node]}} & count[node]);
    end
  end

endmodule
