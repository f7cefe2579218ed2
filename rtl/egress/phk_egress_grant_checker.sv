module phk_egress_grant_checker
  import phk_pkg::*;
#(
    parameter int unsigned NODES = 16,
    localparam int unsigned SOURCE_W = $clog2(NODES),
    localparam int unsigned NEED_W = $clog2(MAX_COST_PAGES + 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           message_valid,
    // verilator lint_off UNUSEDSIGNAL
    input space_msg_t                     message,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           grant_valid,
    input space_msg_t                     grant_msg,
    input logic                           grant_taken,
    input logic                           grant_fire,
    input logic                           wanted,
    input logic                           wanted_sent,
    input logic       [   SOURCE_W-1:0]   wanted_source,
    input logic       [     PAGE_W-1:0]   pool_free,
    input logic       [     PAGE_W-1:0]   lease     [NODES],
    input logic       [      NODES-1:0]   pending_valid,
    input logic                           chosen_valid,
    input logic       [   SOURCE_W-1:0]   chosen_source,
    input logic       [     NEED_W-1:0]   chosen_need
);

  localparam int unsigned POOL_PAGES = pool_pages(NODES);

  // pages held by the pool and the leases together
  int unsigned lease_sum;

  always_comb begin
    lease_sum = 0;
    for (int unsigned s = 0; s < NODES; s++) lease_sum += 32'(lease[s]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(pool_free) + lease_sum == POOL_PAGES)
  else $error("phk_egress_grant: pool and leases do not add up to the pool size");

  // Requests taken, worked out from the messages alone. A source has one from its
  // legal REQUEST until its grant is sent.
  logic [NODES-1:0] requested_q;
  logic             request_legal;

  assign request_legal = message_valid && (message.kind == SPACE_REQUEST)
      && (32'(message.origin) < NODES) && (message.pages != '0)
      && (32'(message.pages) <= MAX_COST_PAGES) && !requested_q[SOURCE_W'(message.origin)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested_q <= '0;
    end else begin
      if (grant_fire) requested_q[chosen_source] <= 1'b0;
      if (request_legal) requested_q[SOURCE_W'(message.origin)] <= 1'b1;
    end
  end

  // one request per source, pending or chosen
  logic [NODES-1:0] chosen_bit;

  assign chosen_bit = chosen_valid ? (NODES'(1) << chosen_source) : '0;

  assert property (@(posedge clk) disable iff (!rst_n) (pending_valid & chosen_bit) == '0)
  else $error("phk_egress_grant: chosen request still pending");

  assert property (@(posedge clk) disable iff (!rst_n) (pending_valid | chosen_bit) == requested_q)
  else $error("phk_egress_grant: requests held differ from the requests taken");

  // grants
  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_fire |-> chosen_valid && (pool_free >= PAGE_W'(chosen_need)))
  else $error("phk_egress_grant: grant of a request that does not fit");

  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_fire |-> requested_q[chosen_source])
  else $error("phk_egress_grant: grant to a source without a request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   wanted == (chosen_valid && (pool_free < PAGE_W'(chosen_need))))
  else $error("phk_egress_grant: wanted differs from the chosen request not fitting");

  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_valid && !grant_taken |=> grant_valid && $stable(grant_msg))
  else $error("phk_egress_grant: grant message changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
                   grant_valid |-> (grant_msg.kind == SPACE_GRANT && grant_msg.pages != '0)
                   || (grant_msg.kind == SPACE_RECALL && grant_msg.pages == '0
                       && grant_msg.cls == '0 && !grant_msg.wanted))
  else $error("phk_egress_grant: malformed grant or recall message");

  // Recalls, seen at the output. A message on the output that was free in the cycle
  // before was decided in that cycle, so it is checked against the state of that cycle.
  logic                free_before_q;
  logic                wanted_before_q;
  logic [SOURCE_W-1:0] chosen_before_q;
  logic [   NODES-1:0] lease_held;
  logic [   NODES-1:0] held_before_q;
  logic [   NODES-1:0] recalled_q;
  logic [   NODES-1:0] wanted_acked_q;
  logic [   NODES-1:0] wanted_now;
  logic                new_message;
  logic                new_recall;
  logic [SOURCE_W-1:0] recall_dest;

  assign new_message = free_before_q && grant_valid;
  assign new_recall = new_message && (grant_msg.kind == SPACE_RECALL);
  assign recall_dest = SOURCE_W'(grant_msg.dest);
  assign wanted_now = wanted_sent ? (NODES'(1) << wanted_source) : '0;

  always_comb begin
    for (int unsigned s = 0; s < NODES; s++) lease_held[s] = (lease[s] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_before_q <= 1'b0;
      wanted_before_q <= 1'b0;
      chosen_before_q <= '0;
      held_before_q <= '0;
      recalled_q <= '0;
      wanted_acked_q <= '0;
    end else begin
      free_before_q <= !grant_valid || grant_taken;
      wanted_before_q <= wanted;
      chosen_before_q <= chosen_source;
      held_before_q <= lease_held;
      if (new_message && grant_msg.kind == SPACE_GRANT) begin
        recalled_q <= '0;
        wanted_acked_q <= '0;
      end else begin
        if (new_recall) recalled_q[recall_dest] <= 1'b1;
        wanted_acked_q <= wanted_acked_q | wanted_now;
      end
    end
  end

  // A wanted acknowledgement is reported in the cycle after it was taken, and was taken
  // while the chosen request did not fit.
  assert property (@(posedge clk) disable iff (!rst_n)
                   wanted_sent |-> wanted_before_q && wanted_source != chosen_before_q)
  else $error("phk_egress_grant: wanted acknowledgement to the chosen source or while it fits");

  assert property (@(posedge clk) disable iff (!rst_n)
                   new_recall |-> wanted_before_q)
  else $error("phk_egress_grant: recall while the chosen request fits or none is chosen");

  assert property (@(posedge clk) disable iff (!rst_n)
                   new_recall |-> 32'(grant_msg.dest) < NODES && recall_dest != chosen_before_q)
  else $error("phk_egress_grant: recall to the chosen source");

  assert property (@(posedge clk) disable iff (!rst_n)
                   new_recall |-> held_before_q[recall_dest])
  else $error("phk_egress_grant: recall to a source without a lease");

  assert property (@(posedge clk) disable iff (!rst_n)
                   new_recall |-> !recalled_q[recall_dest])
  else $error("phk_egress_grant: second recall to a source for one chosen request");

  assert property (@(posedge clk) disable iff (!rst_n)
                   new_recall |-> !wanted_acked_q[recall_dest])
  else $error("phk_egress_grant: recall after a wanted acknowledgement for one chosen request");

  // a holder still owed a recall gets it as soon as the output is free
  logic [NODES-1:0] owed;

  assign owed = lease_held & ~recalled_q & ~wanted_acked_q & ~wanted_now & ~chosen_bit
      & ~(new_recall ? (NODES'(1) << recall_dest) : '0);

  assert property (@(posedge clk) disable iff (!rst_n)
                   wanted && (!grant_valid || grant_taken) && owed != '0 |=> new_recall)
  else $error("phk_egress_grant: recall held back while the chosen request does not fit");

endmodule

bind phk_egress_grant phk_egress_grant_checker #(
    .NODES(NODES)
) u_grant_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .message_valid(space_in.valid),
    .message      (message),
    .grant_valid  (grant_valid),
    .grant_msg    (grant_msg),
    .grant_taken  (grant_taken),
    .grant_fire   (grant_fire),
    .wanted       (wanted),
    .wanted_sent  (wanted_sent),
    .wanted_source(wanted_source),
    .pool_free    (pool_free_q),
    .lease        (lease_q),
    .pending_valid(pending_valid_q),
    .chosen_valid (chosen_valid_q),
    .chosen_source(chosen_source_q),
    .chosen_need  (chosen_need_q)
);
