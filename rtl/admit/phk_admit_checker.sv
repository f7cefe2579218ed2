module phk_admit_checker
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    localparam int unsigned IN_FLIGHT_W = $clog2(phk_pkg::NUM_CLASSES * 255 + 2)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic     [               NODE_W-1:0]                  node_id,
    input logic                                                  inject_ready,
    input logic                                                  stage_valid,
    input logic                                                  link_valid,
    input logic     [                 VC_W-1:0]                  link_vc,
    // verilator lint_off UNUSEDSIGNAL
    // only the control and header copies are checked here
    input flit_t                                                 link_flit,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                  credit_valid,
    input logic     [                 VC_W-1:0]                  credit_vc,
    input logic                                                  ack_valid,
    input logic                                                  ack_ready,
    input ack_msg_t                                              ack_msg,
    input logic                                                  err_protocol,
    input logic                                                  ack_fenced,
    input logic                                                  flow_reset_hit,
    input logic     [        MESH_X*MESH_Y-1:0]                  in_flight_rise,
    input logic                                                  settle_valid,
    input logic     [$clog2(MESH_X*MESH_Y)-1:0]                  settle_dest,
    input logic     [        MESH_X*MESH_Y-1:0][IN_FLIGHT_W-1:0] in_flight,
    input logic                                                  load_head,
    input logic     [                LEN_W-1:0]                  load_len,
    input logic     [               TIME_W-1:0]                  presented,
    input logic     [        FAIR_PERIOD_W-1:0]                  fair_period,
    input logic     [        FAIR_WINDOW_W-1:0]                  fair_window,
    input logic     [                     14:0]                  lead,
    // verilator lint_off UNUSEDSIGNAL
    // the flow number of the smaller mesh leaves the top bits zero
    input logic     [                      7:0]                  flow_reset_flow,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [               TIME_W-1:0]                  now,
    input logic                                                  head_staged,
    input logic                                                  head_fenced,
    input logic                                                  stage_accept,
    // verilator lint_off UNUSEDSIGNAL
    // only the destination, class and length of the staged head are used
    input header_t                                               stage_hdr
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned DEST_W = $clog2(NODES);
  localparam int unsigned FLOWS = NODES * NUM_CLASSES;
  localparam int unsigned FLOW_W = DEST_W + CLASS_W;
  localparam int unsigned IDLE_PERIOD_W = idle_period_w(NODES);

  // verilator lint_off UNUSEDSIGNAL
  // fields outside ordering and flit type are the router's concern
  ctrl_t                link_ctrl;
  header_t              link_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                 link_head;
  logic                 link_tail;
  logic    [FLOW_W-1:0] link_flow;
  logic    [FLOW_W-1:0] ack_flow;

  assign link_ctrl = ctrl_t'(link_flit.ctrl_a[CTRL_W-1:0]);
  assign link_hdr  = header_t'(link_flit.hdr_a[HEADER_W-1:0]);
  assign link_head = link_valid && link_ctrl.ftype[0];
  assign link_tail = link_valid && link_ctrl.ftype[1];
  assign link_flow = {link_hdr.dest[DEST_W-1:0], link_hdr.cls};
  assign ack_flow  = {ack_msg.acker[DEST_W-1:0], ack_msg.cls};

  // shadow state from the link and acknowledgement handshakes
  int unsigned              credit            [NUM_VCS];
  logic                     open_packet;
  logic        [  VC_W-1:0] open_vc;
  int unsigned              outstanding       [  FLOWS] [3];
  logic        [ SEQ_W-1:0] next_seq          [  FLOWS];
  logic        [ NODES-1:0] held;

  // A flow reset clears the flow a cycle late in this model, because the head the unit sends
  // in the reset cycle is on the link in the next one and still takes the old number.
  logic                     flow_reset_q;
  logic        [FLOW_W-1:0] flow_reset_flow_q;

  // The unit checks an acknowledgement a cycle after it arrives, against every head sent up to
  // its arrival cycle, which is the head on the link then. The model does the same.
  logic                     ack_q;
  logic        [FLOW_W-1:0] ack_flow_q;
  mode_e                    ack_mode_q;
  logic                     ack_mode_known_q;
  logic                     ack_head_q;
  int unsigned              ack_visible;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_reset_q <= 1'b0;
      ack_q        <= 1'b0;
    end else begin
      flow_reset_q <= flow_reset_hit;
      ack_q        <= ack_valid && ack_msg.kind[0];
    end
    flow_reset_flow_q <= flow_reset_flow[FLOW_W-1:0];
    ack_flow_q        <= ack_flow;
    ack_mode_q        <= ack_msg.mode;
  end

  assign ack_mode_known_q = (ack_mode_q == MODE_OPEN) || (ack_mode_q == MODE_ORDERED)
      || (ack_mode_q == MODE_RESERVED);
  assign ack_head_q = link_head && (link_flow == ack_flow_q) && (link_hdr.mode == ack_mode_q);

  // the reset reaches the acknowledgements that arrive in its cycle
  always_comb begin
    if (!ack_mode_known_q || (flow_reset_q && (flow_reset_flow_q == ack_flow_q))) begin
      ack_visible = 0;
    end else begin
      ack_visible = outstanding[ack_flow_q][int'(ack_mode_q)] + (ack_head_q ? 1 : 0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int vc = 0; vc < NUM_VCS; vc++) credit[vc] <= VC_DEPTH;
      open_packet <= 1'b0;
      open_vc     <= '0;
      for (int flow = 0; flow < FLOWS; flow ++) begin
        next_seq[flow] <= '0;
        for (int mode = 0; mode < 3; mode++) outstanding[flow][mode] <= 0;
      end
      held <= '0;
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

      if (link_head) begin
        next_seq[link_flow] <= link_hdr.seq + 1'b1;
      end
      if (flow_reset_q) begin
        next_seq[flow_reset_flow_q] <= '0;
      end

      for (int flow = 0; flow < FLOWS; flow ++) begin
        for (int mode = 0; mode < 3; mode++) begin
          if (flow_reset_q && (flow_reset_flow_q == FLOW_W'(flow))) begin
            outstanding[flow][mode] <= 0;
          end else begin
            outstanding[flow][mode] <= outstanding[flow][mode]
                + ((link_head && (link_flow == FLOW_W'(flow)) && (int'(link_hdr.mode) == mode)) ? 1 : 0)
                - ((ack_q && (ack_flow_q == FLOW_W'(flow)) && (int'(ack_mode_q) == mode)
                    && (ack_visible != 0)) ? 1 : 0);
          end
        end
      end

      for (int node = 0; node < NODES; node++) begin
        if (link_head && (link_hdr.mode == MODE_RESERVED)
            && (link_hdr.dest[DEST_W-1:0] == DEST_W'(node))) begin
          held[node] <= 1'b1;
        end else if (ack_valid && ack_msg.kind[1] && (ack_flow[FLOW_W-1:CLASS_W] == DEST_W'(node))) begin
          held[node] <= 1'b0;
        end
      end
    end
  end

  // unexpected acknowledgements
  logic release_unexpected;
  logic release_unexpected_q;
  logic sequenced_report;
  logic release_report;

  // A release in the cycle of a reserved head or the one after is never the new reserved
  // packet's own and is always reported.
  assign release_unexpected = ack_valid && ack_msg.kind[1] && !held[ack_flow[FLOW_W-1:CLASS_W]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_unexpected_q <= 1'b0;
    end else begin
      release_unexpected_q <= release_unexpected;
    end
  end

  // the sequenced part of an acknowledgement of a fenced flow is absorbed without a report
  assign sequenced_report = ack_q && (ack_visible == 0) && !ack_fenced;
  assign release_report   = release_unexpected_q;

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
      link_head |-> link_vc == ((link_hdr.mode == MODE_ORDERED) ? escape_vc(
      link_hdr.cls
  ) : adaptive_vc(
      link_hdr.cls
  )))
  else $error("phk_admit: head on the wrong vc for its mode");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> link_flit.ctrl_a == link_flit.ctrl_b && link_flit.hdr_a == link_flit.hdr_b)
  else $error("phk_admit: copies differ");

  // ordering state
  assert property (@(posedge clk) disable iff (!rst_n)
      link_head |-> link_hdr.seq == next_seq[link_flow])
  else $error("phk_admit: sequence number skipped or repeated");

  assert property (@(posedge clk) disable iff (!rst_n)
      link_head && link_hdr.mode == MODE_RESERVED |-> !held[link_hdr.dest[DEST_W-1:0]])
  else $error("phk_admit: second reservation at one destination");

  assert property (@(posedge clk) disable iff (!rst_n)
      sequenced_report || release_report |=> err_protocol)
  else $error("phk_admit: unexpected acknowledgement not reported");

  // Every comparison with the cycle before waits for a cycle out of reset, because after a
  // reset of one edge the values sampled a cycle earlier are those from before the reset.
  logic running_q;

  always_ff @(posedge clk) running_q <= rst_n;

  assert property (@(posedge clk) disable iff (!rst_n) running_q && err_protocol |-> $past(
      sequenced_report || release_report
  ))
  else $error("phk_admit: protocol error reported for an expected acknowledgement");

  // acknowledgement port
  assert property (@(posedge clk) disable iff (!rst_n) ack_ready)
  else $error("phk_admit: acknowledgement refused");

  assert property (@(posedge clk) disable iff (!rst_n) ack_valid |-> ack_msg.dest == node_id)
  else $error("phk_admit: acknowledgement for another node");

  // reset
  assert property (@(posedge clk) !rst_n |-> !inject_ready)
  else $error("phk_admit: inject accepted during reset");

  // every flit on the link passed the stage register
  assert property (@(posedge clk) disable iff (!rst_n) running_q && link_valid |-> $past(
      stage_valid
  ))
  else $error("phk_admit: flit sent with no flit staged");

  assert property (@(posedge clk) disable iff (!rst_n) !stage_valid |-> inject_ready)
  else $error("phk_admit: empty stage refuses a flit");

  // binary drain counts beside the encoded ones of the unit
  logic [NODES-1:0][IN_FLIGHT_W-1:0] shadow_count;
  logic [NODES-1:0]                  shadow_fall;
  logic [NODES-1:0]                  shadow_zero;
  logic [NODES-1:0]                  shadow_full;
  logic [NODES-1:0]                  in_flight_zero;

  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      shadow_zero[node] = (shadow_count[node] == '0);
      shadow_full[node] = (shadow_count[node] == '1);
      shadow_fall[node] = settle_valid && (settle_dest == DEST_W'(node)) && !shadow_zero[node];
      in_flight_zero[node] = (in_flight[node] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_count <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        if (in_flight_rise[node] && !shadow_fall[node]) begin
          shadow_count[node] <= shadow_count[node] + 1'b1;
        end else if (shadow_fall[node] && !in_flight_rise[node]) begin
          shadow_count[node] <= shadow_count[node] - 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_flight_zero == shadow_zero)
  else $error("phk_admit: drain count zero where the binary count is not, or the reverse");

  assert property (@(posedge clk) disable iff (!rst_n) (in_flight_rise & shadow_full) == '0)
  else $error("phk_admit: packets in flight to a destination overflow their count");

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

  // admission mode of every head, from the rules of the specification and the heads and
  // acknowledgements as the decision sees them

  localparam int unsigned RES_FLITS = PAGE_FLITS * res_pages(NODES);

  longint                   cycles;
  longint                   sent_period     [FLOWS];
  int unsigned              seen            [FLOWS] [3];
  logic                     loose           [FLOWS];
  logic                     ack_late_valid;
  logic                     ack_later_valid;
  ack_msg_t                 ack_late;
  // verilator lint_off UNUSEDSIGNAL
  // the destination of the delayed message is checked on arrival
  ack_msg_t                 ack_later;
  // verilator lint_on UNUSEDSIGNAL
  logic        [FLOW_W-1:0] later_flow;
  logic                     later_counts;
  logic        [FLOW_W-1:0] reset_flow;
  logic        [FLOW_W-1:0] reset_flow_q    [    2];
  logic                     reset_q         [    2];
  logic        [FLOW_W-1:0] stage_flow;
  logic                     model_waited;
  logic                     pick_valid;
  logic                     pick_wait;
  logic                     pick_loose;
  mode_e                    pick_mode;
  logic                     stage_wait;
  mode_e                    stage_mode;
  logic                     stage_loose;

  assign later_flow = {ack_later.acker[DEST_W-1:0], ack_later.cls};
  assign later_counts = ack_later_valid && ack_later.kind[0] && (ack_later.mode == MODE_OPEN
      || ack_later.mode == MODE_ORDERED || ack_later.mode == MODE_RESERVED);
  assign reset_flow = flow_reset_flow[FLOW_W-1:0];
  assign stage_flow = {stage_hdr.dest[DEST_W-1:0], stage_hdr.cls};

  // cycles in a row in which the local escape vc of a class held a flit on the link then or
  // before without its credit, and returned no credit
  int unsigned escape_quiet[NUM_CLASSES];

  always_ff @(posedge clk) begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (!rst_n || (credit[2*cls+1] == VC_DEPTH && !(link_valid && link_vc == VC_W'(2 * cls + 1)))
          || (credit_valid && credit_vc == VC_W'(2 * cls + 1))) begin
        escape_quiet[cls] <= 0;
      end else begin
        escape_quiet[cls] <= escape_quiet[cls] + 1;
      end
    end
  end

  // A head decided this cycle sees the heads decided before it, which are on the link by now,
  // and the sequenced acknowledgements that arrived two cycles ago or earlier. One that finds
  // nothing outstanding changes no count.
  function automatic int unsigned seen_now(logic [FLOW_W-1:0] flow, int mode);
    int unsigned count;
    count = seen[flow][mode];
    if (later_counts && later_flow == flow && int'(ack_later.mode) == mode && count != 0) count--;
    if (link_head && link_flow == flow && int'(link_hdr.mode) == mode) count++;
    return count;
  endfunction

  function automatic logic outstanding_now(logic [FLOW_W-1:0] flow);
    return seen_now(flow, 0) != 0 || seen_now(flow, 1) != 0 || seen_now(flow, 2) != 0;
  endfunction

  // a head on the link was decided, and counts as sent, in the cycle before
  always_comb begin
    logic idle;
    logic held_now;
    idle = (!(link_head && link_flow == stage_flow)
            && (sent_period[stage_flow] + 1 < (cycles >>> IDLE_PERIOD_W)))
        || (escape_quiet[stage_hdr.cls] >= ESCAPE_STALL_CYCLES);
    held_now = held[stage_hdr.dest[DEST_W-1:0]] || (link_head && link_hdr.mode == MODE_RESERVED
        && link_hdr.dest[DEST_W-1:0] == stage_hdr.dest[DEST_W-1:0]);
    stage_wait = 1'b0;
    if (!outstanding_now(stage_flow) && !model_waited && idle) begin
      stage_mode = MODE_OPEN;
    end else if (seen_now(
            stage_flow, int'(MODE_OPEN)
        ) == 0 && seen_now(
            stage_flow, int'(MODE_RESERVED)
        ) == 0 && seen_now(
            stage_flow, int'(MODE_ORDERED)
        ) < 255) begin
      stage_mode = MODE_ORDERED;
    end else if (!held_now && int'(stage_hdr.len) <= RES_FLITS
                 && stage_hdr.dest[DEST_W-1:0] != node_id[DEST_W-1:0]) begin
      stage_mode = MODE_RESERVED;
    end else begin
      stage_mode = MODE_OPEN;
      stage_wait = 1'b1;
    end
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
      model_waited <= 1'b0;
      pick_valid <= 1'b0;
      for (int flow = 0; flow < FLOWS; flow ++) begin
        sent_period[flow] <= -2;
        loose[flow] <= 1'b0;
        for (int mode = 0; mode < 3; mode++) seen[flow][mode] <= 0;
      end
    end else begin
      cycles <= cycles + 1;
      ack_late_valid <= ack_valid;
      ack_later_valid <= ack_late_valid;
      reset_q[0] <= flow_reset_hit;
      reset_q[1] <= reset_q[0];

      if (link_head) sent_period[link_flow] <= (cycles - 1) >>> IDLE_PERIOD_W;
      for (int flow = 0; flow < FLOWS; flow ++) begin
        for (int mode = 0; mode < 3; mode++) seen[flow][mode] <= seen_now(FLOW_W'(flow), mode);
        if (flow_reset_hit && reset_flow == FLOW_W'(flow)) begin
          loose[flow] <= outstanding_now(FLOW_W'(flow));
        end else if (loose[flow] && !outstanding_now(FLOW_W'(flow))) begin
          loose[flow] <= 1'b0;
        end
      end
      if (link_head && ((reset_q[0] && reset_flow_q[0] == link_flow)
                        || (reset_q[1] && reset_flow_q[1] == link_flow))) begin
        loose[link_flow] <= 1'b1;
      end

      if (head_staged && stage_accept) begin
        model_waited <= 1'b0;
      end else if (head_staged && !head_fenced && stage_wait) begin
        model_waited <= 1'b1;
      end
      pick_valid <= head_staged && !head_fenced;
    end
    ack_late <= ack_msg;
    ack_later <= ack_late;
    reset_flow_q[0] <= reset_flow;
    reset_flow_q[1] <= reset_flow_q[0];
    pick_wait <= stage_wait;
    pick_mode <= stage_mode;
    pick_loose <= stage_loose;
  end

  assert property (@(posedge clk) disable iff (!rst_n) now == TIME_W'(cycles))
  else $error("phk_admit: cycle counter %0d where reset gives %0d", now, TIME_W'(cycles));

  assert property (@(posedge clk) disable iff (!rst_n)
      link_head |-> pick_loose || (pick_valid && !pick_wait && link_hdr.mode == pick_mode))
  else
    $error(
        "phk_admit: head sent in mode %s where the rules give %s",
        link_hdr.mode.name(),
        !pick_valid ? "no head" : pick_wait ? "a wait" : pick_mode.name()
    );

endmodule

bind phk_admit phk_admit_checker #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_admit_checker (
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
    .ack_valid      (ack_in.valid),
    .ack_ready      (ack_in.ready),
    .ack_msg        (ack_in.msg),
    .err_protocol   (stat.err_seen[ERR_PROTOCOL]),
    .ack_fenced     (ack_fenced),
    .flow_reset_hit (reset_hit),
    .in_flight_rise (in_flight_rise),
    .settle_valid   (settle_last),
    .settle_dest    (settle_last_dest),
    .in_flight      (in_flight),
    .load_head      (load && next_head),
    .load_len       (inject.flit.hdr.len),
    .presented      (in_flit.birth),
    .fair_period    (cfg.fair_period),
    .fair_window    (cfg.fair_window),
    .lead           (lead),
    .flow_reset_flow(8'(reset_flow)),
    .now            (now),
    .head_staged    (stage_valid && !in_packet && in_head),
    .head_fenced    (head_fenced),
    .stage_accept   (accept),
    .stage_hdr      (in_flit.hdr)
);
