module tb_admit;
  import phk_pkg::*;
  import tb_admit_pkg::*;
  import phk_fault_pkg::*;

  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned NODE_ID = 5;
  localparam int unsigned ORDERED_MAX = 255;
  localparam int unsigned WATCHDOG = 2000000;
  // acknowledgement driven at one edge, registered, then reported
  localparam int unsigned REPORT_DELAY = 3;
  localparam logic [2:0] ECC_PLACE_TABLE = 3'd7;
  localparam int unsigned TABLES = 2;
  localparam int unsigned COUNTS_W = 12;
  localparam int unsigned SENT_CODE_W = SEQ_W + COUNTS_W + secded_check_w(SEQ_W + COUNTS_W);
  localparam int unsigned COUNTS_CODE_W = COUNTS_W + secded_check_w(COUNTS_W);
  // the drain status follows a send or an acknowledgement within this many cycles
  localparam int unsigned DRAIN_SETTLE = 8;
  localparam int unsigned IDLE_PERIOD = 8 * NODES;

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  logic [TIME_W-1:0] now;
  logic [MAX_NODES-1:0] drained;

  always #5 clk = ~clk;

  phk_inject_if inject ();
  phk_link_if link ();
  phk_ack_if ack ();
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
      .ack_in   (ack),
      .stat     (stat),
      .drained  (drained)
  );

  // both copies decoded by the shared decoder
  header_t      link_hdr;
  header_t      link_hdr_b;
  ctrl_t        link_ctrl;
  logic         hdr_single;
  logic         hdr_double;
  logic         ctrl_single;
  logic         ctrl_double;
  header_code_t hdr_fixed;
  ctrl_code_t   ctrl_fixed;

  phk_secded_dec #(
      .DATA_BITS(HEADER_W)
  ) u_hdr_dec (
      .code      (link.flit.hdr_a),
      .data      (link_hdr),
      .code_fixed(hdr_fixed),
      .single_err(hdr_single),
      .double_err(hdr_double)
  );

  phk_secded_dec #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_dec (
      .code      (link.flit.ctrl_a),
      .data      (link_ctrl),
      .code_fixed(ctrl_fixed),
      .single_err(ctrl_single),
      .double_err(ctrl_double)
  );

  assign link_hdr_b = header_t'(link.flit.hdr_b[HEADER_W-1:0]);

  // test settings
  string       test_name;
  int unsigned seed;
  int unsigned num_packets;
  int unsigned max_len;
  int unsigned ack_min;
  int unsigned ack_max;
  int unsigned drain_percent;
  int unsigned gap_percent;
  int unsigned both_percent;
  int unsigned error_percent;
  int unsigned illegal_percent;
  int unsigned dest_choice     [$];
  int unsigned class_limit;
  int unsigned fault_interval;
  int unsigned fault_copy;
  int unsigned min_meets;
  int unsigned window_percent;
  bit          traffic_test;
  int unsigned pause_percent;
  int unsigned pause_until;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    num_packets = 20000;
    max_len = 60;
    ack_min = 5;
    ack_max = 150;
    drain_percent = 85;
    gap_percent = 10;
    both_percent = 30;
    error_percent = 2;
    illegal_percent = 0;
    class_limit = NUM_CLASSES;
    fault_interval = 0;
    fault_copy = 0;
    min_meets = 0;
    window_percent = 0;
    pause_percent = 0;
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
        drain_percent = 15;
        num_packets   = 1500;
      end
      "ordered_limit": begin
        dest_choice = {9};
        class_limit = 1;
        max_len = 1;
        ack_min = 2000;
        ack_max = 2400;
        drain_percent = 100;
        gap_percent = 0;
        num_packets = 1500;
      end
      "reset_mid": begin
        ack_min = 50;
        ack_max = 400;
        num_packets = 1000;
      end
      "long_packets": begin
        max_len = 200;
        num_packets = 800;
      end
      "illegal_acks": begin
        num_packets = 10000;
        illegal_percent = 20;
      end
      "release_window": begin
        num_packets = 12000;
        dest_choice = {2, 9, 11};
        max_len = 8;
        ack_min = 5;
        ack_max = 40;
        illegal_percent = 10;
        window_percent = 50;
        pause_percent = 10;
      end
      "busy_flows": begin
        dest_choice = {9};
        class_limit = 2;
        max_len = 1;
        ack_min = 2;
        ack_max = 12;
        drain_percent = 100;
        gap_percent = 0;
        num_packets = 6000;
        min_meets = 200;
      end
      "fence": ;
      "fence_pair": ;
      "drain": ;
      "reset_edge": ;
      "pending_lost": ;
      "reset_unfenced": ;
      "fair_grow": ;
      "fair_grow_far": ;
      "fair_shrink": ;
      "reset_one_edge": ;
      "idle_period": ;
      "escape_stall": ;
      "ecc_tables": begin
        num_packets = 8000;
        max_len = 8;
        ack_min = 5;
        ack_max = 60;
        fault_interval = 40;
        fault_copy = seed % 2;
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
  end

  // configuration is driven as the register block would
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

  // testbench state
  admit_model   model;
  packet_t      current;
  bit           have_packet;
  int unsigned  flit_index;
  int unsigned  packets_made;
  bit           model_in_packet;
  int unsigned  model_vc;
  bit           model_waited;
  int unsigned  cycle;
  int unsigned  idle_cycles;
  int unsigned  credits_start [NUM_VCS];
  inject_flit_t expected_flit     [      $];
  int unsigned  expected_vc       [      $];
  int unsigned  buffer_count      [NUM_VCS];
  pending_ack_t pending           [      $];
  int unsigned  last_due          [  NODES] [NUM_CLASSES];
  int unsigned  expect_sent       [      3];
  int unsigned  expect_waits;
  int unsigned  seen_sent         [      3];
  int unsigned  seen_waits;
  int unsigned  waited_then_sent;
  int unsigned  ack_switches;
  int unsigned  limit_waits;
  int           last_acker;
  int unsigned  last_ack_cycle;

  // unexpected acknowledgements driven on purpose and the reports they must raise
  report_t      reports           [      $];
  bit           ack_illegal;
  bit           presenting_head;
  int unsigned  presenting_dest;
  int unsigned  presenting_cls;
  int unsigned  illegal_sent;
  int unsigned  illegal_kinds     [      3];
  int unsigned  release_meets;
  int           reserved_go_dest;
  int           window_dest;
  int unsigned  window_same;
  int unsigned  window_next;

  // drain status per destination, as the model last changed it
  bit           drain_model     [MAX_NODES];
  int unsigned  drain_since     [MAX_NODES];
  int unsigned  drain_checks;
  int unsigned  drain_busy;

  // staged flit as the unit should hold it
  bit           model_stage_valid;
  inject_flit_t model_stage;
  bit           delayed_ack;
  ack_msg_t     delayed_msg;
  int           last_go_flow;
  int unsigned  back_to_back;
  int unsigned  meets_same;
  int unsigned  meets_other;

  // faults in the flow tables and the reports they may raise
  int           fault_slot;
  int unsigned  fault_table;
  bit           fault_double;
  int unsigned  faults_applied    [ TABLES] [          2];
  int unsigned  events_seen       [ TABLES] [          2];
  int unsigned  seen_corrected;
  int unsigned  seen_uncorrected;

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // a second reset in mid-traffic starts the whole test again
    if (test_name == "reset_mid") begin
      repeat (5000) @(posedge clk);
      $display("reset in mid-traffic after %0d packets", packets_made);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  function automatic int unsigned applied_total(int unsigned kind);
    int unsigned total;
    total = 0;
    for (int which_table = 0; which_table < TABLES; which_table++)
    total += faults_applied[which_table][kind];
    return total;
  endfunction

  function automatic int unsigned events_total(int unsigned kind);
    int unsigned total;
    total = 0;
    for (int which_table = 0; which_table < TABLES; which_table++)
    total += events_seen[which_table][kind];
    return total;
  endfunction

  function automatic payload_code_t random_payload();
    payload_code_t value;
    for (int bit_index = 0; bit_index < PAYLOAD_CODE_W; bit_index += 32) begin
      value = (value << 32) | payload_code_t'($urandom);
    end
    return value;
  endfunction

  function automatic inject_flit_t make_flit(packet_t pkt, int unsigned index);
    inject_flit_t flit;
    bit head;
    bit tail;
    head = (index == 0);
    tail = (index == pkt.len - 1);
    flit = '0;
    flit.ctrl.ftype = flit_type_e'({tail, head});
    flit.ctrl.error = tail && pkt.error_tail;
    if (head) begin
      flit.hdr.dest = NODE_W'(pkt.dest);
      flit.hdr.src  = NODE_W'(NODE_ID);
      flit.hdr.cls  = CLASS_W'(pkt.cls);
      flit.hdr.len  = LEN_W'(pkt.len);
    end
    flit.birth   = TIME_W'($urandom);
    flit.payload = random_payload();
    return flit;
  endfunction

  function automatic dir_e expected_dir(int unsigned target, int unsigned here);
    if (target > here) return DIR_PLUS;
    if (target < here) return DIR_MINUS;
    return DIR_NONE;
  endfunction

  function automatic mode_e mode_of(decision_e decision);
    case (decision)
      DECIDE_OPEN: return MODE_OPEN;
      DECIDE_ORDERED: return MODE_ORDERED;
      default: return MODE_RESERVED;
    endcase
  endfunction

  function automatic packet_t new_packet();
    packet_t pkt;
    int unsigned pick;
    pkt.dest = dest_choice[$urandom_range(dest_choice.size()-1)];
    pkt.cls = $urandom_range(class_limit - 1);
    pick = $urandom_range(99);
    if (pick < 50 || max_len <= 4) pkt.len = $urandom_range(4, 1);
    else if (pick < 85 || max_len <= 16) pkt.len = $urandom_range(16, 5);
    else pkt.len = $urandom_range(max_len, 17);
    if (pkt.len > max_len) pkt.len = max_len;
    pkt.error_tail = ($urandom_range(99) < error_percent);
    return pkt;
  endfunction

  // A head presented in the cycle of a sequenced acknowledgement meets it in the admission
  // tables, so its flow is never picked for the sequenced part.
  function automatic bit make_illegal_ack(output ack_msg_t msg);
    ack_kind_e kind;
    kind = ack_kind_e'($urandom_range(3, 1));
    msg  = '0;
    for (int attempt = 0; attempt < 16; attempt++) begin
      int unsigned dest;
      int unsigned cls;
      mode_e mode;
      bit sequenced_bad;
      bit release_bad;
      dest = $urandom_range(NODES - 1);
      cls = $urandom_range(NUM_CLASSES - 1);
      mode = (kind == ACK_SEQUENCED) ? mode_e'($urandom_range(2)) : MODE_RESERVED;
      sequenced_bad = (model.outstanding(dest, cls, mode) == 0) &&
          !(presenting_head && presenting_dest == dest && presenting_cls == cls);
      release_bad = !model.held[dest];
      if ((kind == ACK_SEQUENCED && sequenced_bad) || (kind == ACK_RELEASE && release_bad)
          || (kind == ACK_BOTH && sequenced_bad && release_bad)) begin
        msg.dest  = NODE_W'(NODE_ID);
        msg.acker = NODE_W'(dest);
        msg.cls   = CLASS_W'(cls);
        msg.mode  = mode;
        msg.kind  = kind;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // the egress answers in sequence order per flow, releases follow their sequenced ack
  task automatic schedule_acks(int unsigned dest, int unsigned cls, decision_e decision);
    pending_ack_t entry;
    int unsigned  due;
    due = cycle + $urandom_range(ack_max, ack_min);
    if (due <= last_due[dest][cls]) due = last_due[dest][cls] + 1;
    last_due[dest][cls] = due;
    entry.due = due;
    entry.acker = dest;
    entry.cls = cls;
    entry.mode = mode_of(decision);
    if (decision == DECIDE_RESERVED && $urandom_range(99) < both_percent) begin
      entry.kind = ACK_BOTH;
      pending.push_back(entry);
    end else begin
      entry.kind = ACK_SEQUENCED;
      pending.push_back(entry);
      if (decision == DECIDE_RESERVED) begin
        entry.kind = ACK_RELEASE;
        entry.due  = due + $urandom_range(ack_max, 1);
        pending.push_back(entry);
      end
    end
  endtask

  always @(posedge clk) begin
    if (test_name == "fence" || test_name == "fence_pair" || test_name == "drain" ||
        test_name == "reset_edge" || test_name == "pending_lost" || test_name == "idle_period" ||
        test_name == "escape_stall" ||
        traffic_test) begin
      // the fence and traffic tests drive the unit from their own processes
    end else if (!rst_n) begin
      model = new(NODES, NODE_ID, ORDERED_MAX);
      inject.valid <= 1'b0;
      inject.flit <= '0;
      link.credit_valid <= 1'b0;
      link.credit_vc <= '0;
      ack.valid <= 1'b0;
      ack.msg <= '0;
      have_packet = 1'b0;
      flit_index = 0;
      packets_made = 0;
      model_in_packet = 1'b0;
      model_vc = 0;
      model_waited = 1'b0;
      cycle = 0;
      pause_until = 0;
      idle_cycles = 0;
      expected_flit.delete();
      expected_vc.delete();
      pending.delete();
      foreach (buffer_count[vc]) buffer_count[vc] = 0;
      foreach (last_due[dest, cls]) last_due[dest][cls] = 0;
      foreach (expect_sent[mode]) begin
        expect_sent[mode] = 0;
        seen_sent[mode]   = 0;
      end
      expect_waits = 0;
      seen_waits = 0;
      waited_then_sent = 0;
      ack_switches = 0;
      limit_waits = 0;
      last_acker = -1;
      last_ack_cycle = 0;
      reports.delete();
      ack_illegal = 1'b0;
      presenting_head = 1'b0;
      illegal_sent = 0;
      foreach (illegal_kinds[kind]) illegal_kinds[kind] = 0;
      release_meets = 0;
      reserved_go_dest = -1;
      window_dest = -1;
      window_same = 0;
      window_next = 0;
      model_stage_valid = 1'b0;
      delayed_ack = 1'b0;
      last_go_flow = -1;
      fault_slot = -1;
      foreach (faults_applied[which_table, kind]) begin
        faults_applied[which_table][kind] = 0;
        events_seen[which_table][kind] = 0;
      end
      seen_corrected = 0;
      seen_uncorrected = 0;
      back_to_back = 0;
      meets_same = 0;
      meets_other = 0;
      foreach (drain_model[dest]) begin
        drain_model[dest] = (dest < NODES);
        drain_since[dest] = 0;
      end
      drain_checks = 0;
      drain_busy = 0;
      if (inject.ready) fail("inject ready during reset");
    end else begin
      cycle++;
      if (now != TIME_W'(cycle - 1)) fail($sformatf("now %0d in cycle %0d after reset", now, cycle - 1));

      // drain status against the model once a destination has been settled for a while
      foreach (drain_model[dest]) begin
        bit idle_now;
        idle_now = (dest < NODES) && (model.dest_outstanding(dest) == 0);
        if (idle_now != drain_model[dest]) begin
          drain_model[dest] = idle_now;
          drain_since[dest] = cycle;
        end
        if (cycle - drain_since[dest] >= DRAIN_SETTLE) begin
          if (drained[dest] !== idle_now) begin
            fail($sformatf("drain status of destination %0d is %b with %0d packets outstanding",
                           dest, drained[dest], (dest < NODES) ? model.dest_outstanding(dest) : 0));
          end
          drain_checks++;
          if (!idle_now) drain_busy++;
        end
      end

      // statistics
      seen_waits += int'(stat.inc[CNT_ADMIT_WAITS]);
      seen_sent[0] += int'(stat.inc[CNT_OPEN_SENT]);
      seen_sent[1] += int'(stat.inc[CNT_ORDERED_SENT]);
      seen_sent[2] += int'(stat.inc[CNT_RESERVED_SENT]);
      seen_corrected += int'(stat.inc[CNT_ECC_CORRECTED]);
      seen_uncorrected += int'(stat.inc[CNT_ECC_UNCORRECTED]);
      if (stat.err.valid && (stat.err.kind == ERR_ECC_SINGLE || stat.err.kind == ERR_ECC_DOUBLE))
      begin
        int unsigned which_table;
        int unsigned kind;
        which_table = int'(stat.err.detail[2:0]);
        kind = (stat.err.kind == ERR_ECC_DOUBLE) ? 1 : 0;
        if (stat.err.detail[15:3] != 13'(ECC_PLACE_TABLE) || which_table >= TABLES) begin
          fail($sformatf("%s detail %04h names no flow table", stat.err.kind.name(), stat.err.detail
               ));
        end
        events_seen[which_table][kind]++;
        if (faults_applied[which_table][kind] == 0) begin
          fail($sformatf(
               "%s in table %0d before any fault of that kind", stat.err.kind.name(), which_table));
        end
      end else if (stat.err.valid && stat.err.kind != ERR_PROTOCOL) begin
        fail($sformatf("error event %s detail %04h", stat.err.kind.name(), stat.err.detail));
      end
      if ((stat.err_seen & ~NUM_ERR_KINDS'((1 << ERR_ECC_SINGLE) | (1 << ERR_ECC_DOUBLE) |
                                           (1 << ERR_PROTOCOL))) != '0) begin
        fail($sformatf("error kinds %04h reported", stat.err_seen));
      end
      if (stat.err_seen[ERR_PROTOCOL]) begin
        if (reports.size() == 0 || reports[0].due != cycle) begin
          fail("protocol error without an unexpected acknowledgement");
        end
        if (stat.err.kind == ERR_PROTOCOL && stat.err.detail != reports[0].detail) begin
          fail($sformatf(
               "PROTOCOL detail %04h, expected %04h", stat.err.detail, reports[0].detail));
        end
        void'(reports.pop_front());
      end
      if (reports.size() != 0 && reports[0].due <= cycle) begin
        fail($sformatf(
             "unexpected acknowledgement with detail %04h was not reported", reports[0].detail));
      end

      // the flit accepted one cycle earlier must be on the link now
      if (link.valid) begin
        inject_flit_t want;
        int unsigned  want_vc;
        if (expected_flit.size() == 0) fail("flit on the link that was never accepted");
        want = expected_flit.pop_front();
        want_vc = expected_vc.pop_front();
        if (int'(link.vc) != want_vc)
          fail($sformatf("flit on vc %0d, expected %0d", link.vc, want_vc));
        if (ctrl_single || ctrl_double || hdr_single || hdr_double) fail("copy not a code word");
        if (link.flit.ctrl_a != link.flit.ctrl_b || link.flit.hdr_a != link.flit.hdr_b) begin
          fail("copies differ");
        end
        if (link_ctrl != want.ctrl) fail("control field changed");
        if (link_hdr != want.hdr) begin
          fail($sformatf("header %p, expected %p", link_hdr, want.hdr));
        end
        if (link.flit.birth != time_epoch(want.birth) || link.flit.payload != want.payload) begin
          fail("birth or payload changed");
        end
        if (link.flit.level != age_level(time_epoch(now), time_epoch(want.birth))) begin
          fail("age level not that of the link cycle");
        end
        if (buffer_count[link.vc] >= VC_DEPTH) fail("router buffer overrun");
        buffer_count[link.vc]++;
      end
      if (expected_flit.size() != 0) fail("accepted flit did not reach the link in one cycle");

      // admission decision for the staged flit, then the ingress handshake
      reserved_go_dest = -1;
      credits_start = model.credits;
      begin
        bit go;
        bit want_ready;
        inject_flit_t flit;
        flit = model_stage;
        go   = 1'b0;
        if (model_stage_valid && !model_in_packet) begin
          decision_e   decision;
          int unsigned dest;
          int unsigned cls;
          dest = int'(flit.hdr.dest);
          cls = int'(flit.hdr.cls);
          decision = model.decide(dest, cls, int'(flit.hdr.len), model_waited, cycle - 1);
          go = (decision != DECIDE_WAIT) && model.vc_free(decision, cls);
          if (decision == DECIDE_WAIT && model.ordered_count[dest][cls] >= ORDERED_MAX) begin
            limit_waits++;
          end
          if (decision == DECIDE_WAIT && !model_waited) begin
            model_waited = 1'b1;
            expect_waits++;
          end
          if (go) begin
            inject_flit_t want;
            int flow;
            want = flit;
            want.hdr.src = NODE_W'(NODE_ID);
            want.hdr.seq = SEQ_W'(model.next_seq[dest][cls]);
            want.hdr.mode = mode_of(decision);
            want.hdr.route.dx = expected_dir(dest % MESH_X, NODE_ID % MESH_X);
            want.hdr.route.dy = expected_dir(dest / MESH_X, NODE_ID / MESH_X);
            expected_flit.push_back(want);
            expected_vc.push_back(model.vc_of(decision, cls));
            if (decision != DECIDE_OPEN && model_waited) waited_then_sent++;
            if (decision == DECIDE_RESERVED && ack.valid && ack_illegal && ack.msg.kind[1]
                && int'(ack.msg.acker) != dest) begin
              release_meets++;
            end
            if (decision == DECIDE_RESERVED && ack.valid && ack_illegal && ack.msg.kind[1]
                && int'(ack.msg.acker) == dest) begin
              window_same++;
            end
            if (decision == DECIDE_RESERVED) reserved_go_dest = int'(dest);
            if (decision == DECIDE_OPEN && model_waited) fail("model sent a waited packet open");
            flow = int'(dest * NUM_CLASSES + cls);
            if (flow == last_go_flow) back_to_back++;
            last_go_flow = flow;
            if (ack.valid && !ack_illegal && ack.msg.kind[0]) begin
              if (int'(ack.msg.acker) == dest && int'(ack.msg.cls) == cls) meets_same++;
              else meets_other++;
            end
            model.send_head(dest, cls, decision, cycle - 1);
            model.credits[model.vc_of(decision, cls)]--;
            model_vc = model.vc_of(decision, cls);
            model_in_packet = !flit.ctrl.ftype[1];
            model_waited = 1'b0;
            expect_sent[int'(mode_of(decision))]++;
            schedule_acks(dest, cls, decision);
          end else begin
            last_go_flow = -1;
          end
        end else if (model_stage_valid) begin
          go = (model.credits[model_vc] > 0);
          if (go) begin
            inject_flit_t want;
            want = flit;
            want.hdr = '0;
            expected_flit.push_back(want);
            expected_vc.push_back(model_vc);
            model.credits[model_vc]--;
            if (flit.ctrl.ftype[1]) model_in_packet = 1'b0;
          end
        end else begin
          last_go_flow = -1;
        end

        want_ready = !model_stage_valid || go;
        if (inject.ready !== want_ready) begin
          fail($sformatf(
               "ready %b, expected %b (staged %b, in packet %b, staged flit sent %b)",
               inject.ready,
               want_ready,
               model_stage_valid,
               model_in_packet,
               go
               ));
        end
        if (inject.valid && inject.ready) begin
          model_stage_valid = 1'b1;
          model_stage = inject.flit;
        end else if (go) begin
          model_stage_valid = 1'b0;
        end
      end

      // acknowledgements and credits of this cycle
      if (ack.valid && !ack.ready) fail("acknowledgement refused");
      // A sequenced acknowledgement reaches the decision a cycle after a release does, because
      // its count is read from RAM and written back first.
      if (delayed_ack) begin
        string problem;
        problem = model.take_ack(int'(delayed_msg.acker), int'(delayed_msg.cls), delayed_msg.mode,
                                 1'b1, 1'b0);
        if (problem != "") fail($sformatf("testbench sent a bad acknowledgement: %s", problem));
      end
      delayed_ack = ack.valid && !ack_illegal && ack.msg.kind[0];
      delayed_msg = ack.msg;
      if (ack.valid && !ack_illegal) begin
        string problem;
        problem = model.take_ack(int'(ack.msg.acker), int'(ack.msg.cls), ack.msg.mode, 1'b0,
                                 ack.msg.kind[1]);
        if (problem != "") fail($sformatf("testbench sent a bad acknowledgement: %s", problem));
        if (last_acker >= 0 && last_acker != int'(ack.msg.acker) && cycle - last_ack_cycle <= 2) begin
          ack_switches++;
        end
        last_acker = int'(ack.msg.acker);
        last_ack_cycle = cycle;
      end
      if (link.credit_valid) model.credits[link.credit_vc]++;
      model.count_stall(credits_start, link.credit_valid, int'(link.credit_vc));

      // ingress side
      if (inject.valid && inject.ready) begin
        flit_index++;
        if (flit_index == current.len) have_packet = 1'b0;
      end
      // a pause of two idle periods or more lets every flow go idle, so open packets follow
      if (!have_packet && packets_made < num_packets) begin
        current = new_packet();
        have_packet = 1'b1;
        flit_index = 0;
        packets_made++;
        if (pause_percent != 0 && $urandom_range(99) < pause_percent) begin
          pause_until = cycle + $urandom_range(3 * IDLE_PERIOD, 2 * IDLE_PERIOD);
        end
      end
      if (inject.valid && !inject.ready) begin
        inject.valid <= 1'b1;
      end else if (have_packet && cycle >= pause_until && $urandom_range(99) >= gap_percent) begin
        inject.valid <= 1'b1;
        inject.flit  <= make_flit(current, flit_index);
      end else begin
        inject.valid <= 1'b0;
      end

      // the staged head of the next cycle may be decided together with its acknowledgement
      presenting_head = model_stage_valid && !model_in_packet;
      presenting_dest = int'(model_stage.hdr.dest);
      presenting_cls  = int'(model_stage.hdr.cls);

      // router input buffers drain and return credits
      link.credit_valid <= 1'b0;
      if ($urandom_range(99) < drain_percent) begin
        int unsigned start;
        start = $urandom_range(NUM_VCS - 1);
        for (int step = 0; step < NUM_VCS; step++) begin
          int unsigned vc;
          vc = (start + step) % NUM_VCS;
          if (buffer_count[vc] > 0) begin
            buffer_count[vc]--;
            link.credit_valid <= 1'b1;
            link.credit_vc <= VC_W'(vc);
            break;
          end
        end
      end

      // egress acknowledgements, one per cycle, earliest due first
      ack.valid <= 1'b0;
      ack_illegal = 1'b0;
      begin
        int chosen;
        chosen = -1;
        foreach (pending[index]) begin
          if (pending[index].due <= cycle
              && (chosen < 0 || pending[index].due < pending[chosen].due)) begin
            chosen = index;
          end
        end
        // An unexpected release aimed at the cycle of a reserved acceptance to its node, or at
        // the cycle after, goes ahead of the due acknowledgements, which only wait longer.
        window_dest = -1;
        if (window_percent != 0 && $urandom_range(99) < window_percent) begin
          if (reserved_go_dest >= 0) begin
            window_dest = reserved_go_dest;
            window_next++;
          end else if (presenting_head && presenting_dest != NODE_ID
                       && !model.held[presenting_dest]) begin
            window_dest = int'(presenting_dest);
          end
        end
        if (window_dest >= 0) begin
          ack_msg_t msg;
          msg = '0;
          msg.dest = NODE_W'(NODE_ID);
          msg.acker = NODE_W'(window_dest);
          msg.cls = CLASS_W'($urandom_range(NUM_CLASSES - 1));
          msg.mode = MODE_RESERVED;
          msg.kind = ACK_RELEASE;
          ack.valid <= 1'b1;
          ack.msg <= msg;
          ack_illegal = 1'b1;
          illegal_sent++;
          illegal_kinds[int'(msg.kind)-1]++;
          reports.push_back(
              '{due: cycle + REPORT_DELAY,
              detail: {8'(msg.acker), 4'(msg.cls), msg.kind[0], msg.kind[1], 2'(msg.mode)}});
        end else if (chosen >= 0) begin
          ack_msg_t msg;
          msg.dest  = NODE_W'(NODE_ID);
          msg.acker = NODE_W'(pending[chosen].acker);
          msg.cls   = CLASS_W'(pending[chosen].cls);
          msg.mode  = pending[chosen].mode;
          msg.kind  = pending[chosen].kind;
          ack.valid <= 1'b1;
          ack.msg   <= msg;
          pending.delete(chosen);
        end else if ($urandom_range(99) < illegal_percent) begin
          ack_msg_t msg;
          if (make_illegal_ack(msg)) begin
            ack.valid <= 1'b1;
            ack.msg   <= msg;
            ack_illegal = 1'b1;
            illegal_sent++;
            illegal_kinds[int'(msg.kind)-1]++;
            reports.push_back(
                '{due: cycle + REPORT_DELAY,
                detail: {8'(msg.acker), 4'(msg.cls), msg.kind[0], msg.kind[1], 2'(msg.mode)}});
          end
        end
      end

      // end of test
      // one fault at a time in one copy of a flow table
      if (fault_slot >= 0 && phk_fault_was_applied(fault_slot) != 0) begin
        faults_applied[fault_table][int'(fault_double)]++;
        fault_slot = -1;
      end
      if (fault_interval != 0 && fault_slot < 0 && cycle % fault_interval == 0) begin
        string ram;
        int unsigned which;
        int unsigned code_w;
        int flip_a;
        int flip_b;
        which = $urandom_range(3);
        fault_table = which % 2;
        fault_double = $urandom_range(1);
        case (which)
          0: ram = "u_sent_head";
          1: ram = "u_acked_head";
          2: ram = "u_sent_ack";
          default: ram = "u_acked_ack";
        endcase
        code_w = (which == 0) ? SENT_CODE_W : COUNTS_CODE_W;
        flip_a = $urandom_range(code_w - 1);
        flip_b = -1;
        if (fault_double) begin
          do flip_b = $urandom_range(code_w - 1); while (flip_b == flip_a);
        end
        fault_slot = phk_fault_add($sformatf("u_dut.%s.gen_copy[%0d].u_ram", ram, fault_copy), 0, 0,
                                   0, flip_a, flip_b);
        if (fault_slot < 0) fail("no free fault slot");
      end

      if (packets_made == num_packets && !have_packet && !inject.valid && pending.size() == 0
          && reports.size() == 0 && model.quiet() && !link.valid && !ack.valid
          && !model_stage_valid && !delayed_ack) begin
        idle_cycles++;
      end else begin
        idle_cycles = 0;
      end
      if (idle_cycles == 4) begin
        if (seen_sent[0] != expect_sent[0] || seen_sent[1] != expect_sent[1]
            || seen_sent[2] != expect_sent[2]) begin
          fail($sformatf(
               "sent counters %0d/%0d/%0d, model %0d/%0d/%0d",
               seen_sent[0],
               seen_sent[1],
               seen_sent[2],
               expect_sent[0],
               expect_sent[1],
               expect_sent[2]
               ));
        end
        if (seen_waits != expect_waits) begin
          fail($sformatf("wait counter %0d, model %0d", seen_waits, expect_waits));
        end
        if (test_name == "slow_acks" && waited_then_sent == 0) fail("no packet had to wait");
        if (test_name == "ordered_limit" && limit_waits == 0) begin
          fail("the ordered count never reached its limit");
        end
        if (min_meets != 0 && (back_to_back < min_meets || meets_same < min_meets
                               || meets_other < min_meets)) begin
          fail($sformatf(
               "heads of one flow in consecutive cycles %0d, sends meeting an acknowledgement of their own flow %0d and of another %0d",
               back_to_back,
               meets_same,
               meets_other
               ));
        end
        if ((applied_total(
                0
            ) == 0 && seen_corrected != 0) || (applied_total(
                1
            ) == 0 && seen_uncorrected != 0) || seen_corrected < events_total(
                0
            ) || seen_uncorrected < events_total(
                1
            ) || seen_corrected > applied_total(
                0
            ) || seen_uncorrected > applied_total(
                1
            )) begin
          fail($sformatf(
               "ecc counters %0d corrected, %0d uncorrected for %0d and %0d faults",
               seen_corrected,
               seen_uncorrected,
               applied_total(
                   0
               ),
               applied_total(
                   1
               )
               ));
        end
        if (fault_interval != 0) begin
          for (int which_table = 0; which_table < TABLES; which_table++) begin
            if (events_seen[which_table][0] < 3 || events_seen[which_table][1] < 3) begin
              fail($sformatf(
                   "table %0d: %0d single and %0d double errors found of %0d and %0d",
                   which_table,
                   events_seen[which_table][0],
                   events_seen[which_table][1],
                   faults_applied[which_table][0],
                   faults_applied[which_table][1]
                   ));
            end
          end
        end
        if (test_name == "two_destinations" && ack_switches < 100) begin
          fail("acknowledgements from the two destinations rarely met");
        end
        if (window_percent != 0 && (window_same < 20 || window_next < 20)) begin
          fail($sformatf(
               "unexpected releases in the cycle of a reserved acceptance to their node %0d, in the cycle after %0d",
               window_same, window_next));
        end
        if (drain_busy == 0) fail("drain status never checked with packets outstanding");
        if (illegal_percent != 0 && (illegal_kinds[0] < 50 || illegal_kinds[1] < 50
                                     || illegal_kinds[2] < 50 || release_meets < 20)) begin
          fail($sformatf(
               "unexpected acknowledgements %0d/%0d/%0d and releases meeting a reserved head %0d",
               illegal_kinds[0],
               illegal_kinds[1],
               illegal_kinds[2],
               release_meets
               ));
        end
        $display("%0d packets in %0d cycles: open %0d, ordered %0d, reserved %0d, waits %0d",
                 num_packets, cycle, expect_sent[0], expect_sent[1], expect_sent[2], expect_waits);
        $display("waited then sent %0d, adjacent acknowledgements from two nodes %0d",
                 waited_then_sent, ack_switches);
        $display("cycles waiting on the ordered count limit %0d", limit_waits);
        $display(
            "heads of one flow in consecutive cycles %0d, meeting an acknowledgement of their flow %0d, of another %0d",
            back_to_back, meets_same, meets_other);
        $display(
            "faults applied single %0d/%0d double %0d/%0d, found single %0d/%0d double %0d/%0d, counted %0d and %0d",
            faults_applied[0][0], faults_applied[1][0], faults_applied[0][1], faults_applied[1][1],
            events_seen[0][0], events_seen[1][0], events_seen[0][1], events_seen[1][1],
            seen_corrected, seen_uncorrected);
        $display(
            "unexpected acknowledgements %0d (sequenced %0d, release %0d, both %0d), %0d releases met a reserved head",
            illegal_sent, illegal_kinds[0], illegal_kinds[1], illegal_kinds[2], release_meets);
        $display("unexpected releases in the cycle of a reserved acceptance %0d, in the cycle after %0d",
                 window_same, window_next);
        $display("drain status checked %0d times, %0d with packets outstanding", drain_checks,
                 drain_busy);
        $display("TEST PASSED");
        $finish;
      end

      if (cycle >= WATCHDOG) begin
        fail($sformatf(
             "watchdog: %0d of %0d packets made, %0d acknowledgements pending",
             packets_made,
             num_packets,
             pending.size()
             ));
      end
    end
  end

  `include "tb_admit_fence.svh"
  `include "tb_admit_fence_pair.svh"
  `include "tb_admit_drain.svh"
  `include "tb_admit_reset_edge.svh"
  `include "tb_admit_pending_lost.svh"
  `include "tb_admit_traffic.svh"
  `include "tb_admit_idle.svh"
  `include "tb_admit_stall.svh"

  // cycle counter for the age level
  always @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

endmodule
