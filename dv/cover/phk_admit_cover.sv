module phk_admit_cover
  import phk_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  head_go,
    input mode_e head_mode,
    input logic  head_blocked,
    input logic  waited,
    input logic  seq_wrap
);

  // modes
  open_sent :
  cover property (@(posedge clk) disable iff (!rst_n) head_go && head_mode == MODE_OPEN);

  ordered_sent :
  cover property (@(posedge clk) disable iff (!rst_n) head_go && head_mode == MODE_ORDERED);

  reserved_sent :
  cover property (@(posedge clk) disable iff (!rst_n) head_go && head_mode == MODE_RESERVED);

  // waits and how they end
  head_waits :
  cover property (@(posedge clk) disable iff (!rst_n) head_blocked && !waited);

  wait_ends_ordered :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_go && waited && head_mode == MODE_ORDERED);

  wait_ends_reserved :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_go && waited && head_mode == MODE_RESERVED);

  sequence_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) seq_wrap);

endmodule

bind phk_admit phk_admit_cover u_admit_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_go     (head_go),
    .head_mode   (head_mode),
    .head_blocked(inject.valid && !in_packet && in_head && head_wait),
    .waited      (waited),
    .seq_wrap    (head_go && (seq_now == '1))
);
