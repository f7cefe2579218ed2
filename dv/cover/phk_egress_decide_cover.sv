module phk_egress_decide_cover (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic discard,
    input logic in_sequence,
    input logic ahead,
    input logic behind,
    input logic bypass,
    input logic same_vc,
    input logic same_vc_leaving,
    input logic promote_append,
    input logic promote_flush,
    input logic promote_hold,
    input logic chain,
    input logic reset_flush,
    input logic fence_flush,
    input logic fence_start,
    input logic retired_fenced,
    input logic meet,
    input logic meet_recall,
    input logic grant_taken
);

  // heads at their decision
  head_expected :
  cover property (@(posedge clk) disable iff (!rst_n) take && in_sequence && !discard);

  head_ahead_waits :
  cover property (@(posedge clk) disable iff (!rst_n) take && ahead && !discard);

  head_ahead_waits_in_discard :
  cover property (@(posedge clk) disable iff (!rst_n) take && ahead && discard);

  head_behind_retired :
  cover property (@(posedge clk) disable iff (!rst_n) take && behind);

  bypass_taken :
  cover property (@(posedge clk) disable iff (!rst_n) bypass);

  // the vc of the head under decision offers the head behind it
  next_head_same_vc :
  cover property (@(posedge clk) disable iff (!rst_n) same_vc);

  next_head_same_vc_leaving :
  cover property (@(posedge clk) disable iff (!rst_n) same_vc_leaving);

  // promotion
  promotion :
  cover property (@(posedge clk) disable iff (!rst_n) promote_append && !discard);

  promotion_in_discard :
  cover property (@(posedge clk) disable iff (!rst_n) promote_append && discard);

  promotion_chain :
  cover property (@(posedge clk) disable iff (!rst_n) chain);

  promotion_chain_of_three :
  cover property (@(posedge clk) disable iff (!rst_n) chain ##1 chain);

  promotion_held_by_head :
  cover property (@(posedge clk) disable iff (!rst_n) promote_hold);

  // flushes
  flow_reset_flushes_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) reset_flush);

  fence_flushes_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) fence_flush);

  flushed_packet_leaves :
  cover property (@(posedge clk) disable iff (!rst_n) promote_flush);

  fence_started :
  cover property (@(posedge clk) disable iff (!rst_n) fence_start);

  fenced_head_retired :
  cover property (@(posedge clk) disable iff (!rst_n) retired_fenced && !fence_start);

  // acknowledgements and grant messages at the message port
  ack_meets_grant :
  cover property (@(posedge clk) disable iff (!rst_n) meet && !meet_recall);

  ack_meets_recall :
  cover property (@(posedge clk) disable iff (!rst_n) meet && meet_recall);

  ack_then_grant_turn :
  cover property (@(posedge clk) disable iff (!rst_n) meet && !grant_taken ##1 meet && grant_taken);

endmodule

bind phk_egress_decide phk_egress_decide_cover u_decide_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .take           (take),
    .discard        (discard),
    .in_sequence    (in_sequence),
    .ahead          (ahead),
    .behind         (behind),
    .bypass         (bypass),
    .same_vc        (select_valid_q && select_load && !from_link && (candidates != '0) &&
                     (candidate_vc == select_vc_q) && admit.vc_idle[select_vc_q]),
    .same_vc_leaving(select_valid_q && select_load && !from_link && (candidates != '0) &&
                     (candidate_vc == select_vc_q) && !admit.vc_idle[select_vc_q]),
    .promote_append (promote_append),
    .promote_flush  (promote_active && promote_flush_q),
    .promote_hold   (promote_hold),
    .chain          (chain),
    .reset_flush    (flow_reset_valid && (reset_match != '0)),
    .fence_flush    (fence_start && (fence_match != '0)),
    .fence_start    (fence_start),
    .retired_fenced (retired_fenced),
    .meet           (message_load && grant_valid && !ack_empty),
    .meet_recall    (grant_msg.kind == SPACE_RECALL),
    .grant_taken    (grant_taken)
);
