module tb_admit;
  import phk_pkg::*;
  import phk_fault_pkg::*;

  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned NODE_ID = 5;
  localparam int unsigned FLOWS = NODES * NUM_CLASSES;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned SHARE = share_pages(NODES);
  localparam int unsigned POOL = pool_pages(NODES);
  localparam int unsigned CREDIT_DELAY = 3;
  // the drain status follows a send or an acknowledgement within this many cycles
  localparam int unsigned DRAIN_SETTLE = 8;

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  logic [TIME_W-1:0] now;
  logic [MAX_NODES-1:0] drained;

  always #5 clk = ~clk;

  phk_inject_if inject ();
  phk_link_if link ();
  phk_space_if space_in ();
  phk_space_if space_out ();
  phk_stat_if stat ();

  phk_admit #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .node_id  (NODE_W'(NODE_ID)),
      .now      (now),
      .cfg      (cfg),
      .inject   (inject),
      .to_router(link),
      .space_in (space_in),
      .space_out(space_out),
      .stat     (stat),
      .drained  (drained)
  );

  typedef struct {
    int unsigned dest;
    int unsigned cls;
    int unsigned len;
    int unsigned gap;
  } packet_t;

  typedef struct {
    space_msg_t  msg;
    longint      due;
  } timed_msg_t;

  typedef struct {
    int unsigned dest;
    int unsigned cls;
    int unsigned seq;
    mode_e       mode;
    bit          epoch;
    longint      cycle;
  } head_t;

  // test settings
  string       test_name;
  int unsigned seed;
  int unsigned num_packets;
  int unsigned min_len;
  int unsigned max_len;
  int unsigned ack_min;
  int unsigned ack_max;
  int unsigned grant_delay;
  int unsigned gap_percent;
  int unsigned credit_hold_percent;
  int unsigned out_hold_percent;
  int unsigned wanted_percent;
  int unsigned recall_permille;
  int unsigned illegal_percent;
  int unsigned dest_choice[$];
  int unsigned class_limit;
  bit          scripted;
  bit          review;
  bit          directed;
  bit          traffic;
  bit          auto_ack;
  bit          faults_allowed;
  int          held_vc;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    num_packets = 4000;
    min_len = 1;
    max_len = 60;
    ack_min = 5;
    ack_max = 150;
    grant_delay = 20;
    gap_percent = 10;
    credit_hold_percent = 0;
    out_hold_percent = 20;
    wanted_percent = 0;
    recall_permille = 0;
    illegal_percent = 0;
    class_limit = NUM_CLASSES;
    scripted = 1'b0;
    directed = 1'b0;
    traffic = 1'b0;
    auto_ack = 1'b1;
    faults_allowed = 1'b0;
    held_vc = -1;
    for (int node = 0; node < NODES; node++) dest_choice.push_back(node);
    case (test_name)
      "random": ;
      "slow_acks": begin
        ack_min = 100;
        ack_max = 800;
        num_packets = 1500;
      end
      "one_flow": begin
        dest_choice = {9};
        class_limit = 1;
        max_len = 20;
        ack_min = 20;
        ack_max = 120;
      end
      "two_destinations": begin
        dest_choice = {2, 11};
        class_limit = 1;
        max_len = 6;
        ack_min = 2;
        ack_max = 12;
        gap_percent = 0;
      end
      "credit_stall": begin
        credit_hold_percent = 85;
        num_packets = 1500;
      end
      "long_packets": begin
        max_len = 288;
        num_packets = 600;
      end
      "busy_flows": begin
        dest_choice = {9};
        class_limit = 2;
        max_len = 1;
        ack_min = 2;
        ack_max = 12;
        gap_percent = 0;
        num_packets = 6000;
      end
      "wanted_acks": begin
        max_len = 120;
        wanted_percent = 30;
        recall_permille = 20;
        num_packets = 2000;
      end
      "one_flow_rate", "own_port_rate", "sequence_wrap": begin
        dest_choice = {(test_name == "own_port_rate") ? NODE_ID : 9};
        class_limit = 1;
        max_len = 1;
        ack_min = (test_name == "own_port_rate") ? 11 : 15;
        ack_max = ack_min;
        grant_delay = (test_name == "own_port_rate") ? 10 : 12;
        gap_percent = 0;
        out_hold_percent = 0;
        // one flow past the wrap of its 12-bit numbers
        num_packets = (test_name == "sequence_wrap") ? 4500 : 3000;
      end
      "one_flow_pairs": begin
        dest_choice = {9};
        class_limit = 1;
        min_len = 2;
        max_len = 2;
        ack_min = 15;
        ack_max = 15;
        grant_delay = 12;
        gap_percent = 0;
        out_hold_percent = 0;
        num_packets = 2000;
      end
      "illegal_acks": begin
        illegal_percent = 5;
        class_limit = 2;
        num_packets = 3000;
      end
      "own_port": begin
        dest_choice = {NODE_ID};
        max_len = 40;
        num_packets = 1000;
      end
      "reset_mid": begin
        ack_min = 50;
        ack_max = 400;
        num_packets = 1000;
      end
      "ecc_tables": begin
        num_packets = 8000;
        max_len = 8;
        ack_min = 5;
        ack_max = 60;
        faults_allowed = 1'b1;
      end
      "grant_wait", "share_before_grant", "keep_while_asking", "no_idle_return",
          "wanted_return", "unexpected_ack", "unexpected_grant", "two_requests",
          "recall_while_waiting", "need_after_return", "recall_return", "held_limit",
          "mode_only", "follower", "give_with_head", "ack_meets_ask", "request_ahead", "cover_check",
          "grant_then_recall":
      scripted = 1'b1;
      "recall_edge", "lease_ceiling", "own_cover", "late_recall", "far_flow_rate": begin
        scripted = 1'b1;
        review = 1'b1;
      end
      "unexpected_window": begin
        class_limit = 2;
        dest_choice = {2, 9, 11};
        max_len = 40;
        ack_min = 5;
        ack_max = 60;
        num_packets = 10000;
      end
      "fence", "fence_pair", "drain", "reset_edge", "pending_lost", "epoch": begin
        directed = 1'b1;
        auto_ack = 1'b0;
        faults_allowed = 1'b1;
      end
      "reset_unfenced", "fair_grow", "fair_grow_far", "fair_shrink", "reset_one_edge": begin
        traffic = 1'b1;
      end
      "lone_source": begin
        dest_choice = {};
        for (int node = 0; node < NODES; node++) if (node != NODE_ID) dest_choice.push_back(node);
        min_len = 4;
        max_len = 16;
        ack_min = 60;
        ack_max = 60;
        gap_percent = 0;
        out_hold_percent = 0;
        num_packets = 6000;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  end

  // configuration as the register block drives it
  flow_reset_t flow_reset_drive = '0;
  logic [31:0] fair_drive = '0;

  always_comb begin
    cfg = '0;
    cfg.port_enable = '1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) cfg.class_weight[cls] = WEIGHT_RESET;
    cfg.c0_rate = C0_RATE_RESET;
    cfg.c0_burst = C0_BURST_RESET;
    cfg.stall_limit = STALL_LIMIT_RESET;
    cfg.gap_limit = GAP_LIMIT_RESET;
    cfg.flow_reset = flow_reset_drive;
    cfg.fair_period = fair_drive[FAIR_PERIOD+:FAIR_PERIOD_W];
    cfg.fair_window = fair_drive[FAIR_WINDOW+:FAIR_WINDOW_W];
  end

  longint cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now   <= '0;
      cycle <= 0;
    end else begin
      now   <= now + 1'b1;
      cycle <= cycle + 1;
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    if (test_name == "reset_mid") begin
      repeat (3000) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // frames into the unit, each beat carrying the cycle its frame was first presented
  packet_t     to_send[$];
  int unsigned flit_index;
  int unsigned gap_left;
  int unsigned packets_in;
  longint      frame_presented;
  longint      head_presented[$];

  function automatic payload_code_t random_payload();
    payload_code_t value;
    for (int bit_index = 0; bit_index < PAYLOAD_CODE_W; bit_index += 32) begin
      value = (value << 32) | payload_code_t'($urandom);
    end
    return value;
  endfunction

  function automatic inject_flit_t make_flit(packet_t pkt, int unsigned index);
    inject_flit_t flit;
    flit = '0;
    flit.ctrl.ftype = flit_type_e'({index == pkt.len - 1, index == 0});
    if (index == 0) begin
      flit.hdr.dest = NODE_W'(pkt.dest);
      flit.hdr.src  = NODE_W'(NODE_ID);
      flit.hdr.cls  = CLASS_W'(pkt.cls);
      flit.hdr.len  = LEN_W'(pkt.len);
    end
    flit.birth = TIME_W'(frame_presented);
    flit.payload = random_payload();
    return flit;
  endfunction

  function automatic packet_t random_packet();
    packet_t pkt;
    pkt.dest = dest_choice[$urandom_range(dest_choice.size() - 1)];
    pkt.cls = $urandom_range(class_limit - 1);
    pkt.len = $urandom_range(max_len, min_len);
    if ($urandom_range(99) < 60 && max_len > 16) pkt.len = $urandom_range(16, min_len);
    pkt.gap = ($urandom_range(99) < gap_percent) ? $urandom_range(8, 1) : 0;
    return pkt;
  endfunction

  initial begin
    inject.valid = 1'b0;
    inject.flit = '0;
    flit_index = 0;
    gap_left = 0;
    packets_in = 0;
    frame_presented = -1;
    wait (test_name != "");
    if (!scripted && !directed && !traffic) begin
      for (int index = 0; index < num_packets; index++) to_send.push_back(random_packet());
    end
  end

  // a reset drops the frame in progress, which is offered again from its head
  always @(posedge clk) begin
    if (!rst_n) begin
      flit_index = 0;
      frame_presented = -1;
      head_presented.delete();
    end else if (inject.valid && inject.ready) begin
      if (flit_index == 0) head_presented.push_back(frame_presented);
      flit_index++;
      if (flit_index == to_send[0].len) begin
        flit_index = 0;
        frame_presented = -1;
        gap_left = to_send[0].gap;
        void'(to_send.pop_front());
        packets_in++;
      end
    end else if (gap_left != 0) begin
      gap_left--;
    end
    inject.valid <= (to_send.size() != 0) && (gap_left == 0);
    if (to_send.size() != 0 && gap_left == 0) begin
      if (frame_presented < 0) frame_presented = cycle + 1;
      inject.flit <= make_flit(to_send[0], flit_index);
    end
  end

  // local link: heads in order per flow, credits back after a delay
  header_t     link_hdr;
  ctrl_t       link_ctrl;
  int unsigned next_seq      [NODES][NUM_CLASSES];
  bit          epoch_model   [NODES][NUM_CLASSES];
  int unsigned packets_out;
  int unsigned flits_out;
  head_t       heads         [$];
  longint      head_cycle    [$];
  int unsigned credit_due    [$];
  longint      credit_time   [$];
  int unsigned held_credits  [$];
  int unsigned used_model    [NODES];
  bit          reset_pending;
  int unsigned reset_pending_flow;
  int unsigned stamp_late_max;

  assign link_hdr  = header_t'(link.flit.hdr_a[HEADER_W-1:0]);
  assign link_ctrl = ctrl_t'(link.flit.ctrl_a[CTRL_W-1:0]);

  // egress and acknowledgement mesh
  timed_msg_t  acks          [$];
  timed_msg_t  grants        [$];
  timed_msg_t  extra         [$];
  bit          auto_grant;
  int unsigned pool_free     [NODES];
  int unsigned lease_model   [NODES];
  bit          asking        [NODES];
  int unsigned requests_seen;
  int unsigned returns_seen;
  int unsigned protocol_seen;
  int unsigned protocol_expected;
  int          protocol_flow;
  logic [DETAIL_W-1:0] protocol_detail[$];
  longint      last_return   [NODES];
  int unsigned last_return_pages[NODES];
  longint      last_grant    [NODES];
  longint      last_request  [NODES];
  int unsigned last_need     [NODES];
  int unsigned need_seen     [$];
  longint      need_cycle    [$];
  int unsigned returns_at    [NODES];
  int unsigned takes_back_at [NODES];
  int unsigned recalls_sent;
  int unsigned counts        [NUM_COUNTERS];
  longint      last_ack      [NODES];
  longint      first_flit;
  longint      last_flit;
  space_msg_t  out_seen      [$];
  longint      out_seen_cycle[$];

  function automatic space_msg_t make_msg(space_kind_e kind, int unsigned origin, int unsigned cls,
                                          int unsigned pages, bit wanted);
    space_msg_t msg;
    msg.dest = NODE_W'(NODE_ID);
    msg.origin = NODE_W'(origin);
    msg.kind = kind;
    msg.cls = CLASS_W'(cls);
    msg.pages = PAGE_W'(pages);
    msg.wanted = wanted;
    return msg;
  endfunction

  task automatic clear_models();
    credit_due.delete();
    credit_time.delete();
    held_credits.delete();
    acks.delete();
    grants.delete();
    reset_pending = 1'b0;
    foreach (pool_free[node]) begin
      pool_free[node] = POOL;
      lease_model[node] = 0;
      asking[node] = 1'b0;
      used_model[node] = 0;
    end
    foreach (next_seq[node, cls]) next_seq[node][cls] = 0;
    foreach (epoch_model[node, cls]) epoch_model[node][cls] = 1'b0;
  endtask

  initial begin
    auto_grant = 1'b1;
    protocol_flow = -1;
    stamp_late_max = 0;
    foreach (pool_free[node]) begin
      last_return[node] = -1;
      last_grant[node] = -1;
      last_request[node] = -1;
      last_ack[node] = -1;
    end
    clear_models();
    foreach (counts[index]) counts[index] = 0;
  end

  always @(posedge clk) begin
    link.credit_valid <= 1'b0;
    if (!rst_n) begin
      clear_models();
    end else begin
      // link
      if (link.valid) begin
        if (flits_out == 0) first_flit = cycle;
        last_flit = cycle;
        flits_out++;
        if (int'(link.vc) == held_vc) begin
          held_credits.push_back(link.vc);
        end else begin
          credit_due.push_back(link.vc);
          credit_time.push_back(cycle + CREDIT_DELAY);
        end
        if (link_ctrl.ftype[0]) begin
          int unsigned dest;
          int unsigned cls;
          int unsigned late;
          timed_msg_t ack;
          dest = link_hdr.dest;
          cls = link_hdr.cls;
          if (link_hdr.seq != SEQ_W'(next_seq[dest][cls])) begin
            fail($sformatf("flow %0d.%0d sent number %0d where %0d is next", dest, cls,
                           link_hdr.seq, next_seq[dest][cls]));
          end
          if (link_hdr.epoch != epoch_model[dest][cls]) begin
            fail($sformatf("flow %0d.%0d sent epoch %0d where it has %0d", dest, cls,
                           link_hdr.epoch, epoch_model[dest][cls]));
          end
          next_seq[dest][cls] = (next_seq[dest][cls] + 1) % (1 << SEQ_W);
          packets_out++;
          head_cycle.push_back(cycle);
          heads.push_back('{dest, cls, link_hdr.seq, link_hdr.mode, link_hdr.epoch, cycle});
          if (head_presented.size() == 0) fail("head on the link that was never accepted");
          late = int'(EPOCH_W'(link.flit.birth - time_epoch(TIME_W'(head_presented.pop_front()))));
          if (late > stamp_late_max) stamp_late_max = late;
          used_model[dest] += cost_pages(link_hdr.len);
          if (auto_ack) begin
            ack.msg = make_msg(SPACE_ACK, dest, cls, cost_pages(link_hdr.len), 1'b0);
            ack.due = cycle + $urandom_range(ack_max, ack_min);
            acks.push_back(ack);
            acks.sort() with (item.due);
          end
        end
      end

      // A flow reset reaches the heads decided from the cycle after it, so the head of its
      // own cycle, on the link now, still took the old numbering.
      if (reset_pending) begin
        next_seq[reset_pending_flow / NUM_CLASSES][reset_pending_flow % NUM_CLASSES] = 0;
        epoch_model[reset_pending_flow / NUM_CLASSES][reset_pending_flow % NUM_CLASSES] ^= 1'b1;
      end
      reset_pending = flow_reset_drive.valid && flow_reset_drive.src == NODE_W'(NODE_ID)
          && int'(flow_reset_drive.dest) < NODES;
      reset_pending_flow = int'(flow_reset_drive.dest) * NUM_CLASSES + int'(flow_reset_drive.cls);

      if (credit_time.size() != 0 && credit_time[0] <= cycle
          && $urandom_range(99) >= credit_hold_percent) begin
        link.credit_valid <= 1'b1;
        link.credit_vc <= VC_W'(credit_due.pop_front());
        void'(credit_time.pop_front());
      end else if (held_vc < 0 && held_credits.size() != 0) begin
        link.credit_valid <= 1'b1;
        link.credit_vc <= VC_W'(held_credits.pop_front());
      end

      // messages from the unit
      if (space_out.valid && space_out.ready) begin
        int unsigned dest;
        dest = space_out.msg.dest;
        out_seen.push_back(space_out.msg);
        out_seen_cycle.push_back(cycle);
        if (space_out.msg.kind == SPACE_RETURN) begin
          if (space_out.msg.pages > lease_model[dest]) begin
            fail($sformatf("return of %0d pages at %0d holding %0d", space_out.msg.pages, dest,
                           lease_model[dest]));
          end
          lease_model[dest] -= space_out.msg.pages;
          pool_free[dest] += space_out.msg.pages;
          returns_seen++;
          returns_at[dest]++;
          last_return[dest] = cycle;
          last_return_pages[dest] = space_out.msg.pages;
        end else if (space_out.msg.kind == SPACE_REQUEST) begin
          timed_msg_t grant;
          if (asking[dest]) fail($sformatf("second request at %0d", dest));
          if (space_out.msg.pages == 0 || space_out.msg.pages > MAX_COST_PAGES) begin
            fail($sformatf("request of %0d pages", space_out.msg.pages));
          end
          asking[dest] = 1'b1;
          requests_seen++;
          last_request[dest] = cycle;
          last_need[dest] = space_out.msg.pages;
          need_seen.push_back(space_out.msg.pages);
          need_cycle.push_back(cycle);
          grant.msg = make_msg(SPACE_GRANT, dest, space_out.msg.cls, space_out.msg.pages, 1'b0);
          grant.due = cycle + grant_delay;
          grants.push_back(grant);
        end else begin
          fail("admission sent an acknowledgement or a grant");
        end
      end
      space_out.ready <= ($urandom_range(99) >= out_hold_percent);

      // one message into the unit per cycle: extra ones first, then grants that fit, then acks
      space_in.valid <= 1'b0;
      if (extra.size() != 0 && extra[0].due <= cycle) begin
        timed_msg_t msg;
        msg = extra.pop_front();
        if (msg.msg.kind == SPACE_RECALL || (msg.msg.kind == SPACE_ACK && msg.msg.wanted)) begin
          if (int'(msg.msg.origin) < NODES) takes_back_at[msg.msg.origin]++;
        end
        space_in.valid <= 1'b1;
        space_in.msg <= msg.msg;
      end else if (auto_grant && grants.size() != 0 && grants[0].due <= cycle
                   && pool_free[grants[0].msg.origin] >= grants[0].msg.pages) begin
        timed_msg_t grant;
        grant = grants.pop_front();
        pool_free[grant.msg.origin] -= grant.msg.pages;
        lease_model[grant.msg.origin] += grant.msg.pages;
        asking[grant.msg.origin] = 1'b0;
        last_grant[grant.msg.origin] = cycle;
        space_in.valid <= 1'b1;
        space_in.msg <= grant.msg;
      end else if (acks.size() != 0 && acks[0].due <= cycle) begin
        timed_msg_t ack;
        ack = acks.pop_front();
        ack.msg.wanted = ($urandom_range(99) < wanted_percent);
        if (ack.msg.wanted) takes_back_at[ack.msg.origin]++;
        used_model[ack.msg.origin] -= ack.msg.pages;
        if ($urandom_range(99) < illegal_percent) begin
          // the flow part names a class that carries no traffic in this test
          ack.msg.cls = ack.msg.cls ^ 2'b10;
          protocol_expected++;
        end
        last_ack[ack.msg.origin] = cycle;
        space_in.valid <= 1'b1;
        space_in.msg <= ack.msg;
      end else if ($urandom_range(999) < recall_permille) begin
        int unsigned origin;
        origin = dest_choice[$urandom_range(dest_choice.size() - 1)];
        takes_back_at[origin]++;
        recalls_sent++;
        space_in.valid <= 1'b1;
        space_in.msg <= make_msg(SPACE_RECALL, origin, 0, 0, 1'b0);
      end
    end
  end

  // reports and counters
  err_evt_t    events      [$];
  longint      event_cycle [$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < NUM_COUNTERS; index++) counts[index] += stat.inc[index];
      if (stat.err_seen[ERR_PROTOCOL]) protocol_seen++;
      if (stat.err.valid && stat.err.kind == ERR_PROTOCOL) begin
        protocol_detail.push_back(stat.err.detail);
        if (protocol_flow >= 0 && int'(stat.err.detail[15:8]) * NUM_CLASSES
            + int'(stat.err.detail[7:4]) != protocol_flow) begin
          fail($sformatf("PROTOCOL with detail %04h", stat.err.detail));
        end
      end
      if (stat.err.valid) begin
        events.push_back(stat.err);
        event_cycle.push_back(cycle);
      end
      if (!faults_allowed && (stat.err_seen[ERR_ECC_SINGLE] || stat.err_seen[ERR_ECC_DOUBLE]
                              || stat.err_seen[ERR_FLOW_FENCED])) begin
        fail("table error reported with no fault applied");
      end
    end
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    fail($sformatf("watchdog: %0d of %0d packets sent", packets_out, num_packets));
  end

  task automatic settle();
    wait (to_send.size() == 0);
    wait (acks.size() == 0 && grants.size() == 0 && extra.size() == 0);
    repeat (20) @(posedge clk);
  endtask

  // space of the unit at one destination
  function automatic int unsigned lease_at(int unsigned dest);
    return u_dut.lease_q[dest];
  endfunction

  function automatic int unsigned used_at(int unsigned dest);
    return u_dut.used_q[dest];
  endfunction

  task automatic check_idle();
    for (int node = 0; node < NODES; node++) begin
      if (!drained[node]) fail($sformatf("destination %0d not drained", node));
      if (used_at(node) != 0) fail($sformatf("%0d pages still used at %0d", used_at(node), node));
    end
    if (counts[CNT_OPEN_SENT] + counts[CNT_ORDERED_SENT] != packets_out) begin
      fail($sformatf("open %0d and ordered %0d counted for %0d packets", counts[CNT_OPEN_SENT],
                     counts[CNT_ORDERED_SENT], packets_out));
    end
    if (counts[CNT_SPACE_REQUESTS] != requests_seen) begin
      fail($sformatf("%0d requests counted, %0d sent", counts[CNT_SPACE_REQUESTS], requests_seen));
    end
    // a head asks at most once while it waits and once in the decision that sends it
    if (requests_seen > packets_out + counts[CNT_ADMIT_WAITS]) begin
      fail($sformatf("%0d requests for %0d heads and %0d waits", requests_seen, packets_out,
                     counts[CNT_ADMIT_WAITS]));
    end

    // a return goes with a request, a wanted acknowledgement or a recall
    for (int node = 0; node < NODES; node++) begin
      if (returns_at[node] > takes_back_at[node] + requests_at(node)) begin
        fail($sformatf("%0d returns at %0d for %0d requests, wanted acknowledgements and recalls",
                       returns_at[node], node, takes_back_at[node] + requests_at(node)));
      end
    end
  endtask

  function automatic int unsigned requests_at(int unsigned dest);
    int unsigned count = 0;
    foreach (out_seen[index]) begin
      if (out_seen[index].kind == SPACE_REQUEST && out_seen[index].dest == NODE_W'(dest)) count++;
    end
    return count;
  endfunction

  // Every lease is kept while the unit is idle and comes back whole on a recall.
  task automatic check_leases();
    repeat (200) @(posedge clk);
    for (int node = 0; node < NODES; node++) begin
      if (lease_at(node) != lease_model[node]) begin
        fail($sformatf("lease %0d at %0d where the grants and returns give %0d", lease_at(node),
                       node, lease_model[node]));
      end
      if (lease_model[node] != 0) begin
        timed_msg_t recall;
        recall.msg = make_msg(SPACE_RECALL, node, 0, 0, 1'b0);
        recall.due = 0;
        extra.push_back(recall);
      end
    end
    repeat (40) @(posedge clk);
    for (int node = 0; node < NODES; node++) begin
      if (lease_at(node) != 0 || pool_free[node] != POOL) begin
        fail($sformatf("lease %0d left at %0d after a recall", lease_at(node), node));
      end
    end
  endtask

  `include "tb_admit_space.svh"
  `include "tb_admit_fence.svh"
  `include "tb_admit_traffic.svh"
  `include "tb_admit_review.svh"
  `include "tb_admit_epoch.svh"

  initial begin
    wait (rst_n === 1'b1);
    if (review) begin
      run_review();
    end else if (scripted) begin
      run_scripted();
    end else if (directed) begin
      run_directed();
    end else if (traffic) begin
      run_traffic();
    end else begin
      if (test_name == "reset_mid") begin
        wait (rst_n === 1'b0);
        wait (rst_n === 1'b1);
        packets_out = 0;
        flits_out = 0;
        foreach (counts[index]) counts[index] = 0;
        requests_seen = 0;
        head_cycle.delete();
      end
      if (test_name == "unexpected_window") aim_unexpected();
      settle();
      if (test_name inside {"lone_source", "one_flow_rate", "own_port_rate", "one_flow_pairs"}) begin
        check_rate();
      end
      check_leases();
      check_idle();
      if (protocol_seen != protocol_expected) begin
        fail($sformatf("%0d protocol reports for %0d unexpected messages", protocol_seen,
                       protocol_expected));
      end
      if (test_name == "ecc_tables") check_faults();
    end
    $display("packets %0d, requests %0d, returns %0d, waits %0d, open %0d, ordered %0d",
             packets_out, requests_seen, returns_seen, counts[CNT_ADMIT_WAITS],
             counts[CNT_OPEN_SENT], counts[CNT_ORDERED_SENT]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
