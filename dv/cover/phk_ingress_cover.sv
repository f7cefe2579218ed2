module phk_ingress_cover (
    input logic clk,
    input logic rst_n,
    input logic body_beat_error,
    input logic gap_error,
    input logic head_hidden,
    input logic head_and_tail_error
);

  // body errors, dropped while the head is still held and closed by a tail once it has left
  body_error_drop :
  cover property (@(posedge clk) disable iff (!rst_n) body_beat_error && head_hidden);

  body_error_tail :
  cover property (@(posedge clk) disable iff (!rst_n) body_beat_error && !head_hidden);

  gap_drop :
  cover property (@(posedge clk) disable iff (!rst_n) gap_error && head_hidden);

  gap_tail :
  cover property (@(posedge clk) disable iff (!rst_n) gap_error && !head_hidden);

  one_beat_frame_error :
  cover property (@(posedge clk) disable iff (!rst_n) head_and_tail_error);

endmodule

bind phk_ingress phk_ingress_cover u_ingress_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .body_beat_error    (beat && (state == FRAME_PASS) && body_error),
    .gap_error          (gap_error),
    .head_hidden        (queue_head_hidden),
    .head_and_tail_error(beat && first && body_error && s_axis.tlast)
);
