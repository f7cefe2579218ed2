module phk_admit_checker
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    localparam int unsigned NODES = MESH_X * MESH_Y
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic       [     NODE_W-1:0]   node_id,
    input logic                           inject_ready,
    input logic                           stage_valid,
    input logic                           link_valid,
    input logic       [       VC_W-1:0]   link_vc,
    // verilator lint_off UNUSEDSIGNAL
    // only the control and header copies are checked here
    input flit_t                          link_flit,
    // verilator lint_on UNUSEDSIGNAL
    input logic                           credit_valid,
    input logic       [       VC_W-1:0]   credit_vc,
    input logic                           in_valid,
    input logic                           in_ready,
    input space_msg_t                     in_msg,
    input logic                           out_valid,
    input logic                           out_ready,
    input space_msg_t                     out_msg,
    input logic                           err_protocol,
    input logic                           ack_fenced,
    input logic                           flow_reset_hit,
    input logic       [     PAGE_W-1:0]   lease        [NODES],
    input logic       [       PAGE_W:0]   used         [NODES],
    input logic       [     PAGE_W-1:0]   give         [NODES],
    input logic       [      NODES-1:0]   asked,
    input logic       [      NODES-1:0]   ask_waiting,
    input logic       [      NODES-1:0]   out_pick,
    input logic                           out_pick_valid,
    input logic       [  MAX_NODES-1:0]   drained,
    input logic                           head_go,
    input logic                           ask_go,
    input logic       [     PAGE_W-1:0]   head_cost,
    input logic       [     PAGE_W-1:0]   head_lease,
    input logic       [       PAGE_W:0]   head_free,
    input logic                           head_asked,
    input logic                           load_head,
    input logic       [      LEN_W-1:0]   load_len,
    input logic       [     TIME_W-1:0]   presented,
    input logic       [FAIR_PERIOD_W-1:0] fair_period,
    input logic       [FAIR_WINDOW_W-1:0] fair_window,
    input logic       [             14:0] lead,
    // verilator lint_off UNUSEDSIGNAL
    // the flow number of the smaller mesh leaves the top bits zero
    input logic       [              7:0] flow_reset_flow,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [     TIME_W-1:0]   now,
    input logic                           head_staged,
    input logic                           head_fenced,
    input logic                           stage_accept,
    // verilator lint_off UNUSEDSIGNAL
    // only the destination, class and length of the staged head are used
    input header_t                        stage_hdr
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned DEST_W = $clog2(NODES);
  localparam int unsigned FLOWS = NODES * NUM_CLASSES;
  localparam int unsigned FLOW_W = DEST_W + CLASS_W;
  localparam int unsigned POOL = pool_pages(NODES);

  // verilator lint_off UNUSEDSIGNAL
  // fields outside ordering and flit type are the router's concern
  ctrl_t                link_ctrl;
  header_t              link_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                 link_head;
  logic                 link_tail;
  logic    [FLOW_W-1:0] link_flow;
  logic    [DEST_W-1:0] link_dest;
  logic                 in_known;
  logic                 in_ack;
  logic    [FLOW_W-1:0] in_flow;

  assign link_ctrl = ctrl_t'(link_flit.ctrl_a[CTRL_W-1:0]);
  assign link_hdr  = header_t'(link_flit.hdr_a[HEADER_W-1:0]);
  assign link_head = link_valid && link_ctrl.ftype[0];
  assign link_tail = link_valid && link_ctrl.ftype[1];
  assign link_dest = link_hdr.dest[DEST_W-1:0];
  assign link_flow = {link_dest, link_hdr.cls};
  assign in_known  = (32'(in_msg.origin) < NODES);
  assign in_ack    = in_valid && in_known && (in_msg.kind == SPACE_ACK);
  assign in_flow   = {in_msg.origin[DEST_W-1:0], in_msg.cls};

  function automatic int unsigned share_of(int unsigned node);
    return (node == int'(node_id)) ? OWN_SHARE_PAGES : share_pages(NODES);
  endfunction

  function automatic int unsigned free_of(int unsigned node);
    int held;
    held = int'(share_of(node)) + int'(lease[node]);
    return (held > int'(used[node])) ? held - int'(used[node]) : 0;
  endfunction

  // Every comparison with the cycle before waits for a cycle out of reset, because after a
  // reset of one edge the values sampled a cycle earlier are those from before the reset.
  logic running_q;

  always_ff @(posedge clk) running_q <= rst_n;

  // link state from the handshakes
  int unsigned              credit  [NUM_VCS];
  logic                     open_packet;
  logic        [  VC_W-1:0] open_vc;
  logic        [ SEQ_W-1:0] next_seq[  FLOWS];
  logic        [ FLOWS-1:0] epoch_q;

  // A flow reset clears the flow a cycle late in this model, because the head the unit sends
  // in the reset cycle is on the link in the next one and still takes the old number.
  logic                     flow_reset_q;
  logic        [FLOW_W-1:0] flow_reset_flow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_reset_q <= 1'b0;
    end else begin
      flow_reset_q <= flow_reset_hit;
    end
    flow_reset_flow_q <= flow_reset_flow[FLOW_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int vc = 0; vc < NUM_VCS; vc++) credit[vc] <= VC_DEPTH;
      open_packet <= 1'b0;
      open_vc     <= '0;
      for (int flow = 0; flow < FLOWS; flow ++) next_seq[flow] <= '0;
      epoch_q <= '0;
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credit[vc] <= credit[vc]
            - ((link_valid && (link_vc == VC_W'(vc))) ? 1 : 0)
            + ((credit_valid && (credit_vc == VC_W'(vc))) ? 1 : 0);
      end
      if (link_head) begin
        open_packet <= !link_tail;
        open_vc     <= link_vc;
      end else if (link_tail) begin
        open_packet <= 1'b0;
      end
      if (link_head) next_seq[link_flow] <= link_hdr.seq + 1'b1;
      if (flow_reset_q) begin
        next_seq[flow_reset_flow_q] <= '0;
        epoch_q[flow_reset_flow_q]  <= !epoch_q[flow_reset_flow_q];
      end
    end
  end

  // link credits
  assert property (@(posedge clk) disable iff (!rst_n) link_valid |-> credit[link_vc] != 0)
  else $error("phk_admit: flit sent without a credit");

  assert property (@(posedge clk) disable iff (!rst_n)
      credit_valid |-> credit[credit_vc] < VC_DEPTH || (link_valid && link_vc == credit_vc))
  else $error("phk_admit: credit returned beyond the buffer depth");

  // packets on the link
  assert property (@(posedge clk) disable iff (!rst_n) link_head |-> !open_packet)
  else $error("phk_admit: head sent inside a packet");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid && !link_ctrl.ftype[0] |-> open_packet && link_vc == open_vc)
  else $error("phk_admit: body flit outside its packet or vc");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_head |-> (link_hdr.mode == MODE_OPEN && link_vc == adaptive_vc(link_hdr.cls))
      || (link_hdr.mode == MODE_ORDERED && link_vc == escape_vc(link_hdr.cls)))
  else $error("phk_admit: head on the wrong vc for its mode");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> link_flit.ctrl_a == link_flit.ctrl_b && link_flit.hdr_a == link_flit.hdr_b)
  else $error("phk_admit: copies differ");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_head |-> link_hdr.seq == next_seq[link_flow])
  else $error("phk_admit: sequence number skipped or repeated");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_head |-> link_hdr.epoch == epoch_q[link_flow])
  else $error("phk_admit: head sent with epoch %0d where its flow has %0d", link_hdr.epoch,
              epoch_q[link_flow]);

  // reset and stage
  assert property (@(posedge clk) !rst_n |-> !inject_ready)
  else $error("phk_admit: inject accepted during reset");

  assert property (@(posedge clk) disable iff (!rst_n) running_q && link_valid |-> $past(
      stage_valid
  ))
  else $error("phk_admit: flit sent with no flit staged");

  assert property (@(posedge clk) disable iff (!rst_n) !stage_valid |-> inject_ready)
  else $error("phk_admit: empty stage refuses a flit");

  // space held at every destination
  logic [DEST_W-1:0] stage_dest;

  assign stage_dest = stage_hdr.dest[DEST_W-1:0];

  always_comb begin
    if (rst_n) begin
      for (int node = 0; node < NODES; node++) begin
        assert (int'(used[node]) <= int'(share_of(node)) + int'(lease[node]))
        else $error("phk_admit: %0d pages used at %0d beyond the %0d held", used[node], node,
                    share_of(node) + int'(lease[node]));
        assert (int'(lease[node]) <= POOL)
        else $error("phk_admit: lease %0d at %0d beyond the pool", lease[node], node);
        assert (drained[node] == (used[node] == 0))
        else $error("phk_admit: drain bit %0d does not follow the pages used", node);
      end
    end
  end

  // the copy of the staged head's destination and the decision made on it
  assert property (@(posedge clk) disable iff (!rst_n) head_staged |->
      int'(head_free) == free_of(int'(stage_dest)) && head_lease == lease[stage_dest]
      && head_asked == asked[stage_dest])
  else $error("phk_admit: space copy of the staged head differs from destination %0d", stage_dest);

  assert property (@(posedge clk) disable iff (!rst_n) head_go |->
      free_of(int'(stage_dest)) >= int'(head_cost)
      && int'(head_cost) == int'(cost_pages(stage_hdr.len)))
  else $error("phk_admit: head sent to %0d without the space for it", stage_dest);

  // Model of one cycle at every destination: the decision of the staged head, then the message
  // of the cycle, which sees the change made by the decision.
  logic             msg_q;
  space_msg_t       msg_held;
  logic             msg_known;
  logic [DEST_W-1:0] msg_dest;
  logic             pages_bad;
  logic             pages_bad_q;
  logic             ask_want;
  int               ask_need_want;
  int               ask_short;
  int               ask_return;
  int               model_lease[NODES];
  int               model_used [NODES];
  logic             model_asked[NODES];

  assign msg_known = (32'(msg_held.origin) < NODES);
  assign msg_dest  = msg_held.origin[DEST_W-1:0];

  always_comb begin
    pages_bad = msg_q && !msg_known;
    ask_want = 1'b0;
    ask_need_want = 0;
    ask_short = 0;
    ask_return = 0;
    for (int node = 0; node < NODES; node++) begin
      int held_lease;
      int held_used;
      int free;
      int cost;
      int keep;
      int handed;
      logic asking_now;
      held_lease = int'(lease[node]);
      held_used = int'(used[node]);
      asking_now = asked[node];
      free = free_of(node);
      cost = int'(cost_pages(stage_hdr.len));
      keep = 0;
      handed = 0;
      if (head_staged && !head_fenced && stage_dest == DEST_W'(node)) begin
        if (head_go) begin
          held_used += cost;
          free -= cost;
        end
        if (!asking_now && (free + POOL - held_lease >= cost)
            && (free_of(node) < cost || (head_go && free < cost))) begin
          ask_want = 1'b1;
          handed = (held_lease < free) ? held_lease : free;
          held_lease -= handed;
          free -= handed;
          asking_now = 1'b1;
          ask_return = handed;
          ask_short = cost - free;
          ask_need_want = int'(share_of(node)) + held_lease;
          if (ask_short > ask_need_want) ask_need_want = ask_short;
          if (POOL - held_lease < ask_need_want) ask_need_want = POOL - held_lease;
          if (MAX_COST_PAGES < ask_need_want) ask_need_want = MAX_COST_PAGES;
        end
        if (free_of(node) >= cost && !head_go) keep = cost;
      end
      if (msg_q && msg_known && msg_dest == DEST_W'(node)) begin
        if (msg_held.kind == SPACE_ACK) begin
          if (int'(msg_held.pages) > held_used) begin
            pages_bad = 1'b1;
          end else begin
            held_used -= int'(msg_held.pages);
            free += int'(msg_held.pages);
          end
        end else if (msg_held.kind == SPACE_GRANT) begin
          if (!asking_now || held_lease + int'(msg_held.pages) > POOL) begin
            pages_bad = 1'b1;
          end else begin
            held_lease += int'(msg_held.pages);
            free += int'(msg_held.pages);
            asking_now = 1'b0;
          end
        end else if (msg_held.kind != SPACE_RECALL) begin
          pages_bad = 1'b1;
        end
        if ((msg_held.kind == SPACE_ACK && msg_held.wanted) || msg_held.kind == SPACE_RECALL) begin
          handed = (held_lease < free - keep) ? held_lease : free - keep;
          held_lease -= handed;
        end
      end
      model_lease[node] = held_lease;
      model_used[node]  = held_used;
      model_asked[node] = asking_now;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) ask_go == ask_want)
  else $error("phk_admit: request %0s at %0d against the rules", ask_go ? "made" : "missed",
              stage_dest);

  assert property (@(posedge clk) disable iff (!rst_n) ask_go |-> ask_need_want >= ask_short)
  else $error("phk_admit: request at %0d of %0d pages cannot cover the head", stage_dest,
              ask_need_want);

  // lease and used follow the model, and the lease drops only with a request, a wanted
  // acknowledgement or a recall
  int   model_lease_q[NODES];
  int   model_used_q [NODES];
  logic model_asked_q[NODES];
  logic takes_back_q [NODES];

  always_ff @(posedge clk) begin
    for (int node = 0; node < NODES; node++) begin
      model_lease_q[node] <= model_lease[node];
      model_used_q[node]  <= model_used[node];
      model_asked_q[node] <= model_asked[node];
      takes_back_q[node]  <= (ask_go && stage_dest == DEST_W'(node))
          || (msg_q && msg_known && msg_dest == DEST_W'(node)
              && ((msg_held.kind == SPACE_ACK && msg_held.wanted)
                  || msg_held.kind == SPACE_RECALL));
    end
  end

  always_comb begin
    if (rst_n && running_q) begin
      for (int node = 0; node < NODES; node++) begin
        assert (int'(lease[node]) == model_lease_q[node] && int'(used[node]) == model_used_q[node]
                && asked[node] == model_asked_q[node])
        else $error("phk_admit: lease %0d used %0d asked %0d at %0d, the rules give %0d %0d %0d",
                    lease[node], used[node], asked[node], node, model_lease_q[node],
                    model_used_q[node], model_asked_q[node]);
      end
    end
  end

  logic [PAGE_W-1:0] lease_before[NODES];

  always_ff @(posedge clk) lease_before <= lease;

  always_comb begin
    if (rst_n && running_q) begin
      for (int node = 0; node < NODES; node++) begin
        assert (lease[node] >= lease_before[node] || takes_back_q[node])
        else $error("phk_admit: lease returned at %0d without a request, wanted ack or recall",
                    node);
      end
    end
  end

  // pages granted, held and given back, and pages used, from the messages and the link
  int unsigned granted [NODES];
  int unsigned returned[NODES];
  int unsigned charged [NODES];
  int unsigned asking  [NODES];
  logic        give_first[NODES];
  int          need_due[NODES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_q <= 1'b0;
      pages_bad_q <= 1'b0;
      for (int node = 0; node < NODES; node++) begin
        granted[node] <= 0;
        returned[node] <= 0;
        charged[node] <= 0;
        asking[node] <= 0;
        give_first[node] <= 1'b0;
        need_due[node] <= 0;
      end
    end else begin
      msg_q <= in_valid;
      pages_bad_q <= pages_bad;
      for (int node = 0; node < NODES; node++) begin
        int unsigned charge;
        charge = charged[node];
        if (link_head && link_dest == DEST_W'(node)) charge += 32'(cost_pages(link_hdr.len));
        if (msg_q && !pages_bad && msg_held.kind == SPACE_ACK
            && msg_held.origin == NODE_W'(node)) begin
          charge -= 32'(msg_held.pages);
        end
        charged[node] <= charge;
        if (msg_q && !pages_bad && msg_held.kind == SPACE_GRANT
            && msg_held.origin == NODE_W'(node)) begin
          granted[node] <= granted[node] + 32'(msg_held.pages);
          asking[node] <= asking[node] - 1;
        end
        if (out_valid && out_ready && out_msg.dest == NODE_W'(node)) begin
          if (out_msg.kind == SPACE_RETURN) begin
            returned[node] <= returned[node] + 32'(out_msg.pages);
            give_first[node] <= 1'b0;
          end else begin
            asking[node] <= asking[node] + 1;
          end
        end
        if (ask_go && stage_dest == DEST_W'(node)) begin
          need_due[node] <= ask_need_want;
          if (ask_return != 0) give_first[node] <= 1'b1;
        end
      end
    end
    msg_held <= in_msg;
  end

  // A head is charged here when it is on the link, a cycle after the unit charged it.
  always_comb begin
    if (rst_n && running_q) begin
      for (int node = 0; node < NODES; node++) begin
        assert (granted[node] == int'(lease[node]) + int'(give[node]) + returned[node]
                + ((out_valid && out_msg.kind == SPACE_RETURN && out_msg.dest == NODE_W'(node)) ?
                   int'(out_msg.pages) : 0))
        else $error("phk_admit: pages granted to %0d not held nor given back", node);
        assert (int'(used[node]) == charged[node]
                + ((link_head && link_dest == DEST_W'(node)) ? int'(cost_pages(link_hdr.len)) : 0))
        else $error("phk_admit: pages used at %0d differ from the heads sent less those acked",
                    node);
        assert (asking[node] <= 1)
        else $error("phk_admit: second request at %0d before its grant", node);
      end
    end
  end

  // outgoing messages
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      (out_msg.kind == SPACE_RETURN || out_msg.kind == SPACE_REQUEST) && out_msg.origin == node_id
      && 32'(out_msg.dest) < NODES && !out_msg.wanted && out_msg.pages != 0)
  else $error("phk_admit: malformed space message");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_msg.kind == SPACE_RETURN
      |-> out_msg.cls == '0)
  else $error("phk_admit: return with a class");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_msg.kind == SPACE_REQUEST
      |-> int'(out_msg.pages) == need_due[out_msg.dest[DEST_W-1:0]]
      && !give_first[out_msg.dest[DEST_W-1:0]])
  else $error("phk_admit: request of %0d pages where %0d are due, or ahead of its return",
              out_msg.pages, need_due[out_msg.dest[DEST_W-1:0]]);

  assert property (@(posedge clk) disable iff (!rst_n) running_q && $past(out_valid && !out_ready)
      |-> out_valid && out_msg == $past(out_msg))
  else $error("phk_admit: space message changed before it was taken");

  // The picked destination holds a message until the output register loads it, and the
  // choice is made again only once the pick is taken.
  logic [NODES-1:0] waiting;

  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      waiting[node] = (give[node] != '0) || ask_waiting[node];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) out_pick_valid |->
      $onehot(out_pick) && (out_pick & waiting) != '0)
  else $error("phk_admit: picked destination %0h has no message waiting", out_pick);

  assert property (@(posedge clk) disable iff (!rst_n) !out_pick_valid |-> out_pick == '0)
  else $error("phk_admit: pick left set without a message");

  assert property (@(posedge clk) disable iff (!rst_n) running_q && $past(out_pick_valid)
      && $past(out_valid && !out_ready) |-> out_pick_valid && out_pick == $past(out_pick))
  else $error("phk_admit: pick changed while the output was held");

  assert property (@(posedge clk) disable iff (!rst_n) (waiting & ~out_pick) != '0
      |=> out_pick_valid)
  else $error("phk_admit: messages waiting with no pick made");

  assert property (@(posedge clk) disable iff (!rst_n) in_ready)
  else $error("phk_admit: space message refused");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_msg.dest == node_id)
  else $error("phk_admit: space message for another node");

  // flow part of the acknowledgements, checked a cycle after arrival against every head sent
  // up to the arrival cycle, which is the head on the link then
  int unsigned              outstanding[FLOWS];
  logic                     ack_q;
  logic        [FLOW_W-1:0] ack_flow_q;
  int unsigned              ack_visible;
  logic                     flow_bad;
  logic                     flow_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_q <= 1'b0;
      flow_bad_q <= 1'b0;
    end else begin
      ack_q <= in_ack;
      flow_bad_q <= flow_bad;
    end
    ack_flow_q <= in_flow;
  end

  // the reset reaches the acknowledgements that arrive in its cycle
  always_comb begin
    if (flow_reset_q && (flow_reset_flow_q == ack_flow_q)) begin
      ack_visible = 0;
    end else begin
      ack_visible = outstanding[ack_flow_q] + ((link_head && link_flow == ack_flow_q) ? 1 : 0);
    end
  end

  assign flow_bad = ack_q && (ack_visible == 0) && !ack_fenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int flow = 0; flow < FLOWS; flow ++) outstanding[flow] <= 0;
    end else begin
      for (int flow = 0; flow < FLOWS; flow ++) begin
        if (flow_reset_q && (flow_reset_flow_q == FLOW_W'(flow))) begin
          outstanding[flow] <= 0;
        end else begin
          outstanding[flow] <= outstanding[flow]
              + ((link_head && (link_flow == FLOW_W'(flow))) ? 1 : 0)
              - ((ack_q && (ack_flow_q == FLOW_W'(flow)) && (ack_visible != 0)) ? 1 : 0);
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) running_q
      |-> err_protocol == (flow_bad_q || pages_bad_q))
  else $error("phk_admit: protocol report %0d where the message gives flow %0d pages %0d",
              err_protocol, flow_bad_q, pages_bad_q);

  // routing mode of every head: open when nothing of its flow is outstanding as the
  // decision sees it, the heads before it and the acknowledgements of two cycles ago
  longint                   cycles;
  int unsigned              seen       [FLOWS];
  logic                     loose      [FLOWS];
  logic                     ack_late_valid;
  logic                     ack_later_valid;
  logic        [FLOW_W-1:0] ack_late_flow;
  logic        [FLOW_W-1:0] later_flow;
  logic        [FLOW_W-1:0] reset_flow;
  logic        [FLOW_W-1:0] reset_flow_q [2];
  logic                     reset_q      [2];
  logic        [FLOW_W-1:0] stage_flow;
  logic                     pick_valid;
  mode_e                    pick_mode;
  logic                     pick_loose;
  mode_e                    stage_mode;
  logic                     stage_loose;

  assign reset_flow = flow_reset_flow[FLOW_W-1:0];
  assign stage_flow = {stage_dest, stage_hdr.cls};

  function automatic int unsigned seen_now(logic [FLOW_W-1:0] flow);
    int unsigned count;
    count = seen[flow];
    if (ack_later_valid && later_flow == flow && count != 0) count--;
    if (link_head && link_flow == flow) count++;
    return count;
  endfunction

  always_comb begin
    stage_mode = (seen_now(stage_flow) != 0) ? MODE_ORDERED : MODE_OPEN;
    stage_loose = loose[stage_flow]
        || (flow_reset_hit && reset_flow == stage_flow)
        || (reset_q[0] && reset_flow_q[0] == stage_flow)
        || (reset_q[1] && reset_flow_q[1] == stage_flow);
  end

  // A flow reset while packets of the flow are outstanding, or while one of its heads is being
  // sent, leaves the outcome of the flow free, so its heads are not checked until it has
  // drained.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= 0;
      ack_late_valid <= 1'b0;
      ack_later_valid <= 1'b0;
      reset_q <= '{default: 1'b0};
      pick_valid <= 1'b0;
      for (int flow = 0; flow < FLOWS; flow ++) begin
        loose[flow] <= 1'b0;
        seen[flow] <= 0;
      end
    end else begin
      cycles <= cycles + 1;
      ack_late_valid <= in_ack;
      ack_later_valid <= ack_late_valid;
      reset_q[0] <= flow_reset_hit;
      reset_q[1] <= reset_q[0];
      for (int flow = 0; flow < FLOWS; flow ++) begin
        seen[flow] <= seen_now(FLOW_W'(flow));
        if (flow_reset_hit && reset_flow == FLOW_W'(flow)) begin
          loose[flow] <= seen_now(FLOW_W'(flow)) != 0;
        end else if (loose[flow] && seen_now(FLOW_W'(flow)) == 0) begin
          loose[flow] <= 1'b0;
        end
      end
      if (link_head && ((reset_q[0] && reset_flow_q[0] == link_flow)
                        || (reset_q[1] && reset_flow_q[1] == link_flow))) begin
        loose[link_flow] <= 1'b1;
      end
      pick_valid <= head_staged && !head_fenced;
    end
    ack_late_flow <= in_flow;
    later_flow <= ack_late_flow;
    reset_flow_q[0] <= reset_flow;
    reset_flow_q[1] <= reset_flow_q[0];
    pick_mode <= stage_mode;
    pick_loose <= stage_loose;
  end

  assert property (@(posedge clk) disable iff (!rst_n) now == TIME_W'(cycles))
  else $error("phk_admit: cycle counter %0d where reset gives %0d", now, TIME_W'(cycles));

  assert property (@(posedge clk) disable iff (!rst_n)
      link_head |-> pick_loose || (pick_valid && link_hdr.mode == pick_mode))
  else $error("phk_admit: head sent %s where the rules give %s", link_hdr.mode.name(),
              !pick_valid ? "no head" : pick_mode.name());

  // stage_accept is kept for the cover model
  logic unused_accept;
  assign unused_accept = stage_accept;

  // fair share lead, rebuilt from the heads on the link a cycle late

  int unsigned lead_cap;
  int unsigned staged_charge;
  int unsigned staged_charge_q;
  int unsigned lead_cap_q;
  int unsigned lead_cap_qq;
  int unsigned model_lead;
  logic [TIME_W-1:0] presented_q;
  logic [EPOCH_W-1:0] packet_birth;
  logic [EPOCH_W-1:0] stamp_want;
  logic fair_on;
  logic fair_on_q;
  logic head_stamped;

  assign fair_on = (fair_period != '0) && (fair_window != '0);
  assign lead_cap = 256 * ((int'(fair_window) > FAIR_WINDOW_MAX) ? FAIR_WINDOW_MAX : int'(fair_window));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_charge <= 0;
      model_lead    <= 0;
      fair_on_q     <= 1'b0;
    end else begin
      if (load_head) staged_charge <= int'(load_len) * int'(fair_period);
      fair_on_q <= fair_on;
      if (!fair_on_q) begin
        model_lead <= 0;
      end else if (link_head) begin
        model_lead <= (model_lead + staged_charge_q > lead_cap_q) ? lead_cap_q :
            model_lead + staged_charge_q;
      end else begin
        model_lead <= (model_lead > 16) ? model_lead - 16 : 0;
        if (model_lead > 16 && model_lead - 16 > lead_cap_q) model_lead <= lead_cap_q;
      end
    end
    presented_q <= presented;
    if (link_head) packet_birth <= link_flit.birth;
  end

  // the charge and cap of the send cycle, one cycle behind as the link is, and the cap of the
  // cycle before it, which bounds the lead the head takes
  always_ff @(posedge clk) begin
    staged_charge_q <= staged_charge;
    lead_cap_q      <= lead_cap;
    lead_cap_qq     <= lead_cap_q;
  end

  assign head_stamped = fair_on_q && (model_lead != 0) && (link_hdr.mode != MODE_ORDERED);
  assign stamp_want = head_stamped ? time_epoch(
      presented_q + TIME_W'(model_lead / 16)
  ) : time_epoch(
      presented_q
  );

  assert property (@(posedge clk) disable iff (!rst_n) running_q |-> 32'($past(lead)) == model_lead)
  else
    $error("phk_admit: fair share lead %0d where the heads sent give %0d", $past(lead), model_lead);

  assert property (@(posedge clk) disable iff (!rst_n) int'(lead) <= lead_cap_q)
  else $error("phk_admit: lead above the window");

  assert property (@(posedge clk) disable iff (!rst_n) link_head |-> link_flit.birth == stamp_want)
  else $error("phk_admit: head stamped %0d, expected %0d", link_flit.birth, stamp_want);

  // the stamp lies between the presentation and the presentation plus the window
  logic [EPOCH_W-1:0] stamp_since;

  assign stamp_since = link_flit.birth - time_epoch(presented_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      link_head |-> int'(stamp_since) <= lead_cap_qq / 256)
  else $error("phk_admit: head stamped outside its presentation and window");

  logic packet_stamped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_stamped <= 1'b0;
    end else if (link_head) begin
      packet_stamped <= head_stamped;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid && !link_ctrl.ftype[0] |->
      link_flit.birth == (packet_stamped ? packet_birth : time_epoch(
      presented_q
  )))
  else $error("phk_admit: body flit birth differs from its head");

endmodule

bind phk_admit phk_admit_checker #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .node_id        (node_id),
    .inject_ready   (inject.ready),
    .stage_valid    (stage_valid),
    .link_valid     (to_router.valid),
    .link_vc        (to_router.vc),
    .link_flit      (to_router.flit),
    .credit_valid   (to_router.credit_valid),
    .credit_vc      (to_router.credit_vc),
    .in_valid       (space_in.valid),
    .in_ready       (space_in.ready),
    .in_msg         (space_in.msg),
    .out_valid      (space_out.valid),
    .out_ready      (space_out.ready),
    .out_msg        (space_out.msg),
    .err_protocol   (stat.err_seen[ERR_PROTOCOL]),
    .ack_fenced     (ack_fenced),
    .flow_reset_hit (reset_hit),
    .lease          (lease_q),
    .used           (used_q),
    .give           (give_q),
    .asked          (asked_q),
    .ask_waiting    (ask_q),
    .out_pick       (pick_q),
    .out_pick_valid (pick_valid_q),
    .drained        (drained),
    .head_go        (head_go),
    .ask_go         (ask_go),
    .head_cost      (head_cost),
    .head_lease     (head_lease_q),
    .head_free      (head_free_q),
    .head_asked     (head_asked_q),
    .load_head      (load_head),
    .load_len       (inject.flit.hdr.len),
    .presented      (in_flit.birth),
    .fair_period    (cfg.fair_period),
    .fair_window    (cfg.fair_window),
    .lead           (lead),
    .flow_reset_flow(8'(reset_flow)),
    .now            (now),
    .head_staged    (head_staged),
    .head_fenced    (head_fenced),
    .stage_accept   (accept),
    .stage_hdr      (in_flit.hdr)
);
