module phk_output_unit_checker
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X     = 4,
    parameter  int unsigned PORT       = 0,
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
    input logic [      VC_W-1:0]              credit_vc,

    // link births
    input logic    [ NODE_W-1:0] node_id,
    input logic    [ TIME_W-1:0] now,
    input logic                  fair_on,
    input logic                  slot_valid,
    input logic                  slot_top,
    input logic    [EPOCH_W-1:0] slot_birth,
    input header_t               link_header,
    input logic    [EPOCH_W-1:0] link_birth,
    input logic    [  AGE_W-1:0] link_level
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

  // Births as the stage 3 slot gives them, registered beside the link, and the hops from
  // the source of each escape packet to the neighbour, taken from its head on the link.
  localparam int unsigned X_W = $clog2(MESH_X);
  localparam int STEP_X = (PORT == int'(PORT_EAST)) ? 1 : (PORT == int'(PORT_WEST)) ? -1 : 0;
  localparam int STEP_Y = (PORT == int'(PORT_NORTH)) ? 1 : (PORT == int'(PORT_SOUTH)) ? -1 : 0;

  localparam logic [EPOCH_W-1:0] BAND_START = '1 << AGE_BAND_W;

  logic [EPOCH_W-1:0] charged_q;
  logic               top_q;
  logic               fair_on_q;
  int                 hops_q             [VCS];
  int                 link_hops;
  logic [EPOCH_W-1:0] link_epoch;
  logic [EPOCH_W-1:0] bound;
  logic [  AGE_W-1:0] birth_level;
  logic               escape_link;
  logic               unused_link_header;

  assign unused_link_header = ^link_header;

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      charged_q <= slot_birth + EPOCH_W'(AGE_HOP);
      top_q <= slot_top;
    end
    fair_on_q <= fair_on;
  end

  always_comb begin
    int source_x;
    int source_y;
    int next_x;
    int next_y;
    source_x = int'(node_x(link_header.src, X_W));
    source_y = int'(node_y(link_header.src, X_W));
    next_x   = int'(node_x(node_id, X_W)) + STEP_X;
    next_y   = int'(node_y(node_id, X_W)) + STEP_Y;
    if (link_type[0]) begin
      link_hops = ((source_x > next_x) ? source_x - next_x : next_x - source_x) +
          ((source_y > next_y) ? source_y - next_y : next_y - source_y);
    end else begin
      link_hops = hops_q[link_vc];
    end
    link_epoch = time_epoch(now);
    birth_level = age_level(link_epoch, link_birth);
    bound = link_epoch + EPOCH_W'(1) + EPOCH_W'(AGE_HOP * link_hops);
    escape_link = link_vc[0] && (PORT != int'(PORT_LOCAL));
  end

  always_ff @(posedge clk) begin
    if (link_valid && link_type[0]) begin
      hops_q[link_vc] <= link_hops;
    end
  end

  credit_vc_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid |-> {1'b0, credit_vc} < (VC_W + 1)'(VCS));

  // the level on the link is the level of the birth it carries
  link_level_from_birth :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> link_level == birth_level);

  birth_without_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid && !(fair_on_q && escape_link) |->
      link_birth == (top_q ? link_epoch - AGE_TOP : charged_q));

  // A charged birth is cut back to the bound, never moved later, and the result never
  // leads the bound, which would put the bound in the top band of its elapsed range.
  escape_birth_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid && fair_on_q && escape_link |->
      link_birth == (top_q ? link_epoch - AGE_TOP : charged_q) ||
      (!top_q && link_birth == bound));

  escape_birth_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid && fair_on_q && escape_link && !top_q |->
      EPOCH_W'(bound - link_birth) < BAND_START);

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
    .MESH_X (MESH_X),
    .PORT   (PORT),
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
    .credit_vc    (out_link.credit_vc),
    .node_id      (node_id),
    .now          (now),
    .fair_on      (fair_on),
    .slot_valid   (slot_valid_q),
    .slot_top     (slot_top_q),
    .slot_birth   (slot.flit.birth),
    .link_header  (link_flit_q.hdr_a[phk_pkg::HEADER_W-1:0]),
    .link_birth   (link_flit_q.birth),
    .link_level   (link_flit_q.level)
);
