module phk_egress_reader_cover (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic head_valid,
    input logic head_ready
);

  // a promoted packet appended alone to idle queues is read before it is taken
  head_waits_for_read :
  cover property (@(posedge clk) disable iff (!rst_n) load && head_valid && !head_ready);

endmodule

bind phk_egress_reader phk_egress_reader_cover u_reader_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (load),
    .head_valid(head_valid),
    .head_ready(head_ready)
);
