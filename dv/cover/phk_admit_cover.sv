module phk_admit_cover
  import phk_pkg::*;
#(
    parameter int unsigned NODES = 16,
    localparam int unsigned DEST_W = $clog2(NODES)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              head_go,
    input mode_e             head_mode,
    input logic              head_blocked,
    input logic              waited,
    input logic              seq_wrap,
    input logic              ask_go,
    input logic              head_asked,
    input logic [DEST_W-1:0] head_dest,
    input logic              credit_hold_return,
    input logic              recall_return,
    input logic              wanted_return,
    input logic              grant_taken,
    input logic [DEST_W-1:0] grant_dest,
    input logic              return_then_request,
    input logic              pick_held,
    input logic              fence_head,
    input logic              fence_ack,
    input logic              fenced_drop,
    input logic              fenced_ack,
    input logic              flow_reset
);

  // modes
  open_sent :
  cover property (@(posedge clk) disable iff (!rst_n) head_go && head_mode == MODE_OPEN);

  ordered_sent :
  cover property (@(posedge clk) disable iff (!rst_n) head_go && head_mode == MODE_ORDERED);

  sequence_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) seq_wrap);

  // waits for space and how they end
  head_waits_for_space :
  cover property (@(posedge clk) disable iff (!rst_n) head_blocked && !waited);

  wait_ends_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_go && waited && head_mode == MODE_OPEN);

  wait_ends_ordered :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_go && waited && head_mode == MODE_ORDERED);

  // requests and grants
  request_while_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) ask_go && !head_go);

  request_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) ask_go && head_go);

  // A request stays outstanding after the head that made it or waited on it has left, so
  // its grant arrives with no head of its own. Set a cycle ahead, so that the grant comes
  // in a later cycle than the send.
  logic [NODES-1:0] asked_sent_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_sent_q <= '0;
    end else begin
      if (head_go && (head_asked || ask_go)) asked_sent_q[head_dest] <= 1'b1;
      if (grant_taken) asked_sent_q[grant_dest] <= 1'b0;
    end
  end

  grant_after_head_sent :
  cover property (@(posedge clk) disable iff (!rst_n) grant_taken && asked_sent_q[grant_dest]);

  // lease returned by a message
  recall_returns_lease :
  cover property (@(posedge clk) disable iff (!rst_n) recall_return);

  wanted_ack_returns_lease :
  cover property (@(posedge clk) disable iff (!rst_n) wanted_return);

  credit_wait_keeps_cost :
  cover property (@(posedge clk) disable iff (!rst_n) credit_hold_return);

  // outgoing queue
  return_ahead_of_request :
  cover property (@(posedge clk) disable iff (!rst_n) return_then_request);

  pick_held_by_output :
  cover property (@(posedge clk) disable iff (!rst_n) pick_held);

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

// A message at the staged head's destination returns through the copy, and any other
// through the shared update. A return of the decision of that cycle is left out.
bind phk_admit phk_admit_cover #(
    .NODES(NODES)
) u_admit_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .head_go            (head_go),
    .head_mode          (head_mode),
    .head_blocked       (head_staged && !head_fits && !head_fenced),
    .waited             (waited),
    .seq_wrap           (head_go && (seq_now == '1)),
    .ask_go             (ask_go),
    .head_asked         (head_asked_q),
    .head_dest          (space_dest_q),
    .credit_hold_return (hold_fit && copy_takes_back && (after.give != '0)),
    .recall_return      (msg_recall && (msg_at_head ? (!ask_go && (after.give != '0))
                                                    : (origin_step.give != '0))),
    .wanted_return      (msg_ack && msg_wanted && (msg_at_head ? (!ask_go && (after.give != '0))
                                                                : (origin_step.give != '0))),
    .grant_taken        (msg_grant && !pages_unexpected),
    .grant_dest         (msg_dest),
    .return_then_request((send_give & ask_q) != '0),
    .pick_held          (pick_valid_q && space_out.valid && !space_out.ready),
    .fence_head         (fence_head),
    .fence_ack          (fence_ack),
    .fenced_drop        (drop_go && !fence_head),
    .fenced_ack         (ack_valid && ack_fenced && !fence_ack),
    .flow_reset         (reset_hit && fenced_q[reset_flow])
);
