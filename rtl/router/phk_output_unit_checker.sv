module phk_output_unit_checker
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS),
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [       VCS-1:0][COUNT_W-1:0] credits,
    input logic [       VCS-1:0]              busy,
    input logic [       VCS-1:0][ PORT_W-1:0] owner,
    input logic [       VCS-1:0]              returned,
    input logic [       VCS-1:0]              sent_first,
    input logic [       VCS-1:0]              sent_second,
    input logic                               first_head,
    input logic [    PORT_W-1:0]              first_source,
    input logic                               second_head,
    input logic [    PORT_W-1:0]              second_source,
    input logic                               link_valid,
    input logic [VC_INDEX_W-1:0]              link_vc,
    input logic [           1:0]              link_type,
    input logic                               credit_valid,
    input logic [      VC_W-1:0]              credit_vc
);

  logic [VCS-1:0][COUNT_W-1:0] link_credits;
  logic [VCS-1:0]              in_packet;
  logic [VCS-1:0]              link_send;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      link_send[vc] = link_valid && (link_vc == VC_INDEX_W'(vc));
    end
  end

  // credits and packet framing as seen on the link
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_credits <= {VCS{COUNT_W'(DEPTH)}};
      in_packet <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        link_credits[vc] <= link_credits[vc] + COUNT_W'(returned[vc]) - COUNT_W'(link_send[vc]);
        if (link_send[vc]) begin
          in_packet[vc] <= !link_type[1];
        end
      end
    end
  end

  credit_vc_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid |-> {1'b0, credit_vc} < (VC_W + 1)'(VCS));

  for (genvar vc = 0; vc < VCS; vc++) begin : gen_vc
    credits_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) credits[vc] <= COUNT_W'(DEPTH));

    credit_return_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        returned[vc] |-> credits[vc] < COUNT_W'(DEPTH) || sent_first[vc] || sent_second[vc]);

    overlapped_sends_differ :
    assert property (@(posedge clk) disable iff (!rst_n) !(sent_first[vc] && sent_second[vc]));

    no_send_without_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_first[vc] || sent_second[vc] |-> credits[vc] != '0);

    // one packet per output vc at a time
    head_takes_free_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
        (sent_first[vc] && first_head) || (sent_second[vc] && second_head) |-> !busy[vc]);

    body_from_owner_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_first[vc] && !first_head |-> busy[vc] && owner[vc] == first_source);

    body_from_owner_second :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_second[vc] && !second_head |-> busy[vc] && owner[vc] == second_source);

    link_send_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n) link_send[vc] |-> link_credits[vc] != '0);

    link_credits_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) link_credits[vc] <= COUNT_W'(DEPTH));

    no_interleave_on_link :
    assert property (@(posedge clk) disable iff (!rst_n)
        link_send[vc] |-> link_type[0] == !in_packet[vc]);

    if (vc % 2 == 0) begin : gen_adaptive
      // adaptive vcs take a new head only with every credit back
      atomic_on_allocation :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sent_first[vc] && first_head) || (sent_second[vc] && second_head) |->
          credits[vc] == COUNT_W'(DEPTH));

      atomic_on_link :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_send[vc] && link_type[0] |-> link_credits[vc] == COUNT_W'(DEPTH));
    end
  end

endmodule

bind phk_output_unit phk_output_unit_checker #(
    .CLASSES(CLASSES),
    .DEPTH  (DEPTH)
) u_output_unit_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .credits      (credits),
    .busy         (busy),
    .owner        (owner),
    .returned     (returned),
    .sent_first   (sent_first),
    .sent_second  (sent_second),
    .first_head   (send.first_head),
    .first_source (send.first_source),
    .second_head  (send.second_head),
    .second_source(send.second_source),
    .link_valid   (link_valid_q),
    .link_vc      (link_vc_q),
    .link_type    (link_flit_q.ctrl_a[phk_pkg::CTRL_W-1-:2]),
    .credit_valid (out_link.credit_valid),
    .credit_vc    (out_link.credit_vc)
);
