module phk_egress_decide_cover #(
    parameter int unsigned NODES = 16,
    localparam int unsigned SOURCE_W = $clog2(NODES)
) (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic discard,
    input logic reserved,
    input logic in_sequence,
    input logic promote,
    input logic [SOURCE_W-1:0] source,
    input logic [NODES-1:0] slot_held,
    input logic head_wait,
    input logic held_behind,
    input logic bypass_valid,
    input logic contended,
    input logic prefer_reserved,
    input logic class_wait,
    input logic overtake,
    input logic refill,
    input logic chose,
    input logic fence_start,
    input logic fence_retire,
    input logic fenced_append,
    input logic fenced_arrival,
    input logic check_lost,
    input logic flow_reset
);

  // fences at the destination
  fence_at_reserved_decision :
  cover property (@(posedge clk) disable iff (!rst_n) fence_start);

  fenced_reserved_retired :
  cover property (@(posedge clk) disable iff (!rst_n) fence_retire && !fence_start);

  fenced_inorder_appended_for_drop :
  cover property (@(posedge clk) disable iff (!rst_n) fenced_append);

  fenced_arrival_kept_off_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) fenced_arrival);

  check_word_lost :
  cover property (@(posedge clk) disable iff (!rst_n) check_lost);

  fenced_flow_reset :
  cover property (@(posedge clk) disable iff (!rst_n) flow_reset);

  // reserved packets
  reserved_in_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) take && reserved && in_sequence && !discard);

  reserved_to_slot :
  cover property (@(posedge clk) disable iff (!rst_n) take && reserved && !in_sequence);

  reserved_to_slot_in_discard :
  cover property (@(posedge clk) disable iff (!rst_n) take && reserved && !in_sequence && discard);

  promote_after_append :
  cover property (@(posedge clk) disable iff (!rst_n) promote && !discard);

  promote_after_retire :
  cover property (@(posedge clk) disable iff (!rst_n) promote && discard);

  // slots that already held a waiting packet when the port entered discard
  logic discard_q;
  logic [NODES-1:0] held_at_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
      held_at_entry_q <= '0;
    end else begin
      discard_q <= discard;
      if (discard && !discard_q) held_at_entry_q <= slot_held;
      else if (!discard) held_at_entry_q <= '0;
    end
  end

  held_at_entry_retired :
  cover property (@(posedge clk) disable iff (!rst_n)
      promote && discard && held_at_entry_q[source]);

  // in-order heads
  oldest_does_not_fit :
  cover property (@(posedge clk) disable iff (!rst_n) head_wait);

  held_behind_oldest :
  cover property (@(posedge clk) disable iff (!rst_n) head_wait && held_behind);

  reserved_turn :
  cover property (@(posedge clk) disable iff (!rst_n) contended && prefer_reserved && take);

  bypass :
  cover property (@(posedge clk) disable iff (!rst_n) bypass_valid);

  // class tiers
  wait_for_class_head :
  cover property (@(posedge clk) disable iff (!rst_n) class_wait);

  class0_during_wait :
  cover property (@(posedge clk) disable iff (!rst_n) overtake && take);

  refill_without_choice :
  cover property (@(posedge clk) disable iff (!rst_n) refill && !chose);

endmodule

bind phk_egress_decide phk_egress_decide_cover #(
    .NODES(NODES)
) u_decide_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .take           (take),
    .discard        (discard),
    .reserved       (reserved),
    .in_sequence    (in_sequence && !fence_retire),
    .promote        (promote),
    .source         (source),
    .slot_held      (slot_valid_q & slot_waiting_q),
    .head_wait      (head_wait),
    .held_behind    ((pending_inorder & ~(NUM_VCS'(1) << chosen_vc)) != '0),
    .bypass_valid   (bypass_valid),
    .contended      (contended),
    .prefer_reserved(prefer_reserved_q),
    .class_wait     (hold_q && !class_request[hold_cls_q]),
    .overtake       (overtake),
    .refill         (refill),
    .chose          (pick != '0),
    .fence_start    (fence_start),
    .fence_retire   (fence_retire),
    .fenced_append  (ready_push[0] && ready_data[0].drop),
    .fenced_arrival (take && !take_front && !reserved && !discard && output_idle && arrival_fenced),
    .check_lost     (check_q && check_known_q && !check_prev_hit && expected_read_lost[1]),
    .flow_reset     (flow_reset_valid && fenced_q[flow_reset_flow])
);
