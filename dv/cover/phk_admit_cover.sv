module phk_admit_cover
  import phk_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  head_go,
    input mode_e head_mode,
    input logic  head_blocked,
    input logic  waited,
    input logic  seq_wrap,
    input logic  fence_head,
    input logic  fence_ack,
    input logic  fenced_drop,
    input logic  fenced_ack,
    input logic  flow_reset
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

  // fences and their reset
  fence_at_head :
  cover property (@(posedge clk) disable iff (!rst_n) fence_head);

  fence_at_ack :
  cover property (@(posedge clk) disable iff (!rst_n) fence_ack);

  fenced_frame_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) fenced_drop);

  fenced_ack_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) fenced_ack);

  fenced_flow_reset :
  cover property (@(posedge clk) disable iff (!rst_n) flow_reset);

endmodule

bind phk_admit phk_admit_cover u_admit_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_go     (head_go),
    .head_mode   (head_mode),
    .head_blocked(inject.valid && !in_packet && in_head && head_wait),
    .waited      (waited),
    .seq_wrap    (head_go && (seq_now == '1)),
    .fence_head  (fence_head),
    .fence_ack   (fence_ack),
    .fenced_drop (drop_go && !fence_head),
    .fenced_ack  (ack_valid && ack_sequenced && ack_fenced && !fence_ack),
    .flow_reset  (reset_hit && fenced_q[reset_flow])
);
