  // Order by sequence number. A flow's open head is held in the network while ordered packets
  // behind it land first, wait and are promoted when the open head is appended.

  // promotions and the message port
  int unsigned grant_passed = 0;
  int unsigned ack_passed = 0;
  int unsigned grant_passed_most = 0;
  int unsigned ack_passed_most = 0;
  int unsigned port_meetings = 0;
  int unsigned paired_acks = 0;
  int unsigned head_age[NUM_VCS];
  int unsigned head_age_most = 0;
  int unsigned descriptors_most = 0;

  always @(posedge clk) begin
    if (rst_n && running) begin
      // a grant and an acknowledgement both waiting when the message register loads
      if (u_dut.u_decide.message_load && u_dut.grant_valid && !u_dut.u_decide.ack_empty) begin
        port_meetings++;
        if (u_dut.grant_taken) begin
          grant_passed++;
          ack_passed = 0;
        end else begin
          ack_passed++;
          grant_passed = 0;
        end
        if (grant_passed > grant_passed_most) grant_passed_most = grant_passed;
        if (ack_passed > ack_passed_most) ack_passed_most = ack_passed;
      end
      if (u_dut.u_decide.ack_push_q == 2'b11) paired_acks++;
      // Cycles a landed head waits at the front of its vc for its decision. The next head of
      // the vc can be pending from the cycle after, so the count starts again at a take.
      for (int v = 0; v < NUM_VCS; v++) begin
        if (u_dut.u_decide.take && u_dut.u_decide.select_vc_q == VC_W'(v)) head_age[v] = 0;
        else if (u_dut.u_decide.pending[v]) head_age[v]++;
        else head_age[v] = 0;
        if (head_age[v] > head_age_most) head_age_most = head_age[v];
      end
      begin
        int unsigned held = DESCRIPTORS - $countones(u_dut.u_decide.free_q);
        if (held > descriptors_most) descriptors_most = held;
      end
    end
  end

  // a flow whose first packet is held in the network and whose later packets land first
  task automatic held_flow(int unsigned src, int unsigned cls, int unsigned followers,
                           int unsigned hold, ref tb_packet first, ref tb_packet rest[$]);
    rest.delete();
    first = make(src, cls, 1 + $urandom_range(3));
    first.force_escape = 0;
    first.delay = hold;
    for (int n = 0; n < followers; n++) begin
      tb_packet p = make(src, cls, 1 + $urandom_range(5));
      p.force_escape = 1;
      p.delay = 1;
      rest.push_back(p);
    end
  endtask

  function automatic int unsigned other_source(int unsigned n);
    int unsigned src = 1 + n % (NODES - 1);
    return (src == NODE_ID) ? 0 : src;
  endfunction

  // out-of-sequence heads of one flow are appended in sequence order
  task automatic test_out_of_order();
    int unsigned rounds = 12;
    void'($value$plusargs("rounds=%d", rounds));
    ready_percent = 100;
    for (int round = 0; round < rounds; round++) begin
      tb_packet first;
      tb_packet rest[$];
      int unsigned promotions = promoted.size();
      held_flow(other_source(round), round % NUM_CLASSES, 2 + round % 5, 300, first, rest);
      wait_drained(100);
      foreach (rest[i]) begin
        if (rest[i].head_cycle > first.head_cycle)
          model.fail($sformatf("round %0d: %s landed after its predecessor", round, rest[i].name()));
        if (rest[i].outcome != OUT_DELIVERED)
          model.fail($sformatf("round %0d: %s ended %s", round, rest[i].name(), rest[i].outcome.name()));
      end
      if (promoted.size() - promotions != rest.size())
        model.fail($sformatf("round %0d: %0d promotions for %0d waiting packets", round,
                             promoted.size() - promotions, rest.size()));
    end
  endtask

  // a chain of waiting packets of one flow is promoted one per cycle
  task automatic test_promote_chain();
    int unsigned rounds = 6;
    ready_percent = 100;
    for (int round = 0; round < rounds; round++) begin
      tb_packet first;
      tb_packet rest[$];
      int unsigned promotions = promoted.size();
      held_flow(other_source(2 * round), round % NUM_CLASSES, 8, 400, first, rest);
      wait_drained(100);
      if (promoted.size() - promotions != rest.size()) begin
        model.fail($sformatf("round %0d: %0d promotions for %0d waiting packets", round,
                             promoted.size() - promotions, rest.size()));
      end else begin
        for (int i = promotions + 1; i < promoted.size(); i++) begin
          if (promoted[i] != promoted[i-1] + 1)
            model.fail($sformatf("round %0d: promotion %0d %0d cycles after the one before", round,
                                 i - promotions, promoted[i] - promoted[i-1]));
        end
        $display("round %0d: %0d promotions from cycle %0d to %0d", round, rest.size(),
                 promoted[promotions], promoted[$]);
      end
    end
  endtask

  // A head behind its expected number is retired at its decision with its acknowledgement and
  // one PROTOCOL report, and the flow goes on from the expected number.
  task automatic test_behind_head();
    int skips[6] = '{-1, -2, -5, -100, -2047, -3};
    ready_percent = 100;
    for (int round = 0; round < 6; round++) begin
      tb_packet first;
      tb_packet wrong;
      tb_packet last;
      int unsigned reports;
      longint discards;
      first = make(1, round % NUM_CLASSES, 1 + round % 3);
      first.delay = 1;
      wait_drained(40);
      reports = protocol_reports;
      discards = counters[CNT_TX_DISCARDS];
      wrong = make(1, round % NUM_CLASSES, 1 + round % 2);
      wrong.seq_skip = skips[round];
      wrong.seq_keep = 1'b1;
      wrong.droppable = 1'b1;
      wrong.delay = 1;
      last = make(1, round % NUM_CLASSES, 2);
      last.delay = 30;
      wait_drained(60);
      if (protocol_reports != reports + 1)
        model.fail($sformatf("round %0d: %0d protocol reports for one head behind", round,
                             protocol_reports - reports));
      if (protocol_detail[15:4] != {8'(wrong.src), 4'(wrong.cls)})
        model.fail($sformatf("round %0d: protocol detail %04h for %s", round, protocol_detail,
                             wrong.name()));
      if (wrong.outcome == OUT_DELIVERED) model.fail($sformatf("round %0d: %s delivered", round, wrong.name()));
      if (counters[CNT_TX_DISCARDS] != discards + 1)
        model.fail($sformatf("round %0d: TX_DISCARDS rose by %0d", round,
                             counters[CNT_TX_DISCARDS] - discards));
      if (last.outcome != OUT_DELIVERED)
        model.fail($sformatf("round %0d: %s after the head behind not delivered", round, last.name()));
    end
  endtask

  // FLOW_FENCE then FLOW_RESET of a flow at this port, as software does it
  task automatic reset_flow(int unsigned src, int unsigned cls);
    @(negedge clk);
    cfg.flow_reset = '{valid: 1'b0, src: NODE_W'(src), dest: NODE_W'(NODE_ID), cls: CLASS_W'(cls),
                       fence: 1'b1};
    @(negedge clk);
    cfg.flow_reset = '{valid: 1'b1, src: NODE_W'(src), dest: NODE_W'(NODE_ID), cls: CLASS_W'(cls),
                       fence: 1'b0};
    model.next_seq[tb_model::key(src, cls)] = 0;
    model.epoch[tb_model::key(src, cls)] ^= 1'b1;
    @(negedge clk);
    cfg.flow_reset = '0;
  endtask

  // Packets ahead of a number that never comes wait with their pages until a flow reset
  // retires them, each with its acknowledgement, TX_DISCARDS and EGRESS_DROP, and the flow
  // starts again at 0.
  task automatic test_flow_reset_waiting();
    ready_percent = 100;
    for (int round = 0; round < 6; round++) begin
      int unsigned src = other_source(round);
      int unsigned cls = round % NUM_CLASSES;
      int unsigned key = tb_model::key(src, cls);
      tb_packet waiting[$];
      tb_packet after;
      longint discards = counters[CNT_TX_DISCARDS];
      int unsigned drops = flow_drop_reports[key];
      int unsigned count = 1 + round % 4;
      for (int n = 0; n < count; n++) begin
        tb_packet p = make(src, cls, 1 + $urandom_range(6));
        if (n == 0) p.seq_skip = 3 + round;
        p.droppable = 1'b1;
        p.delay = 1;
        waiting.push_back(p);
      end
      wait_drained(40);
      foreach (waiting[i]) begin
        if (waiting[i].acks != 0)
          model.fail($sformatf("round %0d: waiting %s acknowledged", round, waiting[i].name()));
      end
      if ($countones(u_dut.u_decide.waiting_q) != count)
        model.fail($sformatf("round %0d: %0d packets waiting, %0d sent ahead", round,
                             $countones(u_dut.u_decide.waiting_q), count));
      reset_flow(src, cls);
      after = make(src, cls, 3);
      wait_drained(60);
      foreach (waiting[i]) begin
        if (waiting[i].acks != 1 || waiting[i].outcome == OUT_DELIVERED)
          model.fail($sformatf("round %0d: %s after the reset: %0d acks, %s", round,
                               waiting[i].name(), waiting[i].acks, waiting[i].outcome.name()));
      end
      if (counters[CNT_TX_DISCARDS] - discards != count)
        model.fail($sformatf("round %0d: TX_DISCARDS rose by %0d for %0d waiting", round,
                             counters[CNT_TX_DISCARDS] - discards, count));
      if (flow_drop_reports[key] - drops != count)
        model.fail($sformatf("round %0d: %0d drop reports for %0d waiting", round,
                             flow_drop_reports[key] - drops, count));
      if (after.seq != 0 || after.outcome != OUT_DELIVERED)
        model.fail($sformatf("round %0d: %s after the reset not delivered", round, after.name()));
    end
  endtask

  // Discard entry retires every packet of the four class queues, each with one acknowledgement.
  task automatic test_discard_queues();
    tb_packet sent[$];
    int unsigned queued = 0;
    int unsigned classes = 0;
    int unsigned acks_before;
    cfg.stall_limit = 400;
    ready_percent = 100;
    sink_block = 1'b1;
    for (int n = 0; n < 40; n++) begin
      tb_packet p = make(other_source(n), n % NUM_CLASSES, 1 + n % 6);
      p.droppable = 1'b1;
      sent.push_back(p);
    end
    wait_cycles(300);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      queued += u_dut.u_reader.u_classes.count_q[c];
      if (u_dut.u_reader.u_classes.count_q[c] != 0) classes++;
    end
    acks_before = model.acks_seen;
    if (classes != NUM_CLASSES) model.fail($sformatf("%0d class queues hold packets", classes));
    while (!u_dut.discard) @(posedge clk);
    wait_cycles(100);
    if (model.acks_seen - acks_before < queued)
      model.fail($sformatf("%0d acknowledgements for %0d packets queued at discard entry",
                           model.acks_seen - acks_before, queued));
    $display("%0d packets in %0d class queues at entry, %0d acknowledged in discard", queued,
             classes, model.acks_seen - acks_before);
    sink_block = 1'b0;
    wait_drained(200);
  endtask

  // Every source at its share and the pool leased behind a stopped sink: the store is full and
  // every head is still taken at once.
  task automatic test_full_store();
    int unsigned held_most = 0;
    cfg.stall_limit = '0;
    ready_percent = 100;
    sink_block = 1'b1;
    for (int n = 0; n < 40; n++) begin
      for (int s = 0; s < NODES; s++) begin
        tb_packet p = make(s, n % NUM_CLASSES, (n % 5 == 0) ? 5 + n % 30 : 1 + n % 8);
      end
    end
    repeat (6000) begin
      int unsigned held = 0;
      @(posedge clk);
      for (int s = 0; s < NODES; s++) held += model.used[s];
      if (held > held_most) held_most = held;
    end
    // The store is full when every page that no packet uses is free at a source whose next
    // head does not fit, or in the pool below the need of the chosen request.
    begin
      int unsigned used_pages = 0;
      int unsigned source_free = 0;
      int unsigned pool_free = u_dut.u_grant.pool_free_q;
      for (int s = 0; s < NODES; s++) begin
        used_pages += model.used[s];
        source_free += model.free(s);
        if (source_queue[s].size() != 0 && model.free(s) >= int'(source_queue[s][0].cost()))
          model.fail($sformatf("source %0d holds %0d free pages for a head of %0d", s,
                               model.free(s), source_queue[s][0].cost()));
      end
      if (model.to_send.size() != 0 || u_dut.u_grant.pending_valid_q != '0 &&
          (!u_dut.u_grant.chosen_valid_q || pool_free >= u_dut.u_grant.chosen_need_q))
        model.fail($sformatf("%0d pool pages free beside a request that fits", pool_free));
      if (used_pages + source_free + pool_free != STORE_PAGES)
        model.fail($sformatf("%0d pages used, %0d free at the sources and %0d in the pool",
                             used_pages, source_free, pool_free));
      $display("store full: %0d pages held by the sources, %0d used at the end, %0d free at the sources, %0d in the pool, chosen need %0d",
               held_most, used_pages, source_free, pool_free, u_dut.u_grant.chosen_need_q);
    end
    $display("%0d descriptors at most, landed heads waited at most %0d cycles", descriptors_most,
             head_age_most);
    if (head_age_most > 3) model.fail($sformatf("a landed head waited %0d cycles", head_age_most));
    sink_block = 1'b0;
    wait_drained(400);
  endtask

  // ACK and GRANT share the message port under load and neither waits behind more than one
  // message of the other.
  task automatic test_ack_grant_share();
    ready_percent = 100;
    ack_ready_percent = 60;
    for (int n = 0; n < 600; n++) begin
      void'(make(other_source(n), n % NUM_CLASSES, (n % 3 == 0) ? $urandom_range(120, 20) :
                 $urandom_range(4, 1)));
    end
    wait_drained(400);
    $display("%0d grants, %0d acks, %0d meetings at the message port, most in a row %0d grants and %0d acks",
             model.grants_seen, model.acks_seen, port_meetings, grant_passed_most, ack_passed_most);
    if (port_meetings == 0) model.fail("acknowledgements and grants never met");
    if (grant_passed_most > 1 || ack_passed_most > 1)
      model.fail("a message waited behind more than one of the other kind");
  endtask

  // A waiting packet is read out straight after its promotion.
  task automatic test_promote_then_output();
    int closest = -1;
    ready_percent = 100;
    for (int k = 0; k < 12; k++) begin
      tb_packet first;
      tb_packet rest[$];
      int unsigned promotions = promoted.size();
      held_flow(1, 0, 1, 40 + k, first, rest);
      wait_drained(60);
      if (promoted.size() != promotions + 1) begin
        model.fail($sformatf("round %0d: %0d promotions", k, promoted.size() - promotions));
      end else begin
        int gap = int'(rest[0].first_beat_cycle - promoted[$]);
        $write("%0d ", gap);
        if (closest < 0 || gap < closest) closest = gap;
      end
    end
    $display("= cycles from promotion to the first beat, per round");
    if (closest < 0 || closest > 8)
      model.fail($sformatf("promoted packet out no sooner than %0d cycles", closest));
  endtask

  // The successor of an open head is decided before it (and waits), or one, two or more cycles
  // after it, where its expected number comes from the writes not yet in the table.
  task automatic test_successor_timing();
    int offsets[$];
    bit hit[int];
    ready_percent = 100;
    for (int k = 0; k < 30; k++) begin
      tb_packet first;
      tb_packet second;
      first = make(1, 0, 1);
      first.force_escape = 0;
      first.delay = 12;
      second = make(1, 0, 1);
      second.force_escape = 1;
      second.delay = 2 + k % 20;
      while (!decided.exists(first.seq) || !decided.exists(second.seq)) @(posedge clk);
      offsets.push_back(int'(decided[second.seq] - decided[first.seq]));
      hit[int'(decided[second.seq] - decided[first.seq])] = 1'b1;
      decided.delete(first.seq);
      decided.delete(second.seq);
      wait_drained(60);
    end
    foreach (offsets[i]) $write("%0d ", offsets[i]);
    $display("= successor decision minus predecessor decision, per round");
    if (!hit.exists(1) || !hit.exists(2) || !hit.exists(3))
      model.fail("successor not decided one, two and three cycles after its predecessor");
    begin
      bit earlier = 1'b0;
      foreach (hit[d]) if (d < 0) earlier = 1'b1;
      if (!earlier) model.fail("successor never decided before its predecessor");
    end
  endtask

  // an error-tailed packet waiting ahead of its predecessor is retired when it is read
  task automatic test_dropped_waiting();
    ready_percent = 70;
    for (int k = 0; k < 8; k++) begin
      tb_packet first;
      tb_packet second;
      tb_packet third;
      int unsigned src = 1 + k % 3;
      first = make(src, k % NUM_CLASSES, 10);
      first.force_escape = 0;
      first.delay = 150;
      second = make(src, k % NUM_CLASSES, 8);
      second.force_escape = 1;
      second.delay = 1;
      second.error_tail = 1'b1;
      second.flits = 3 + k % 5;
      second.fill();
      third = make(src, k % NUM_CLASSES, 6);
      third.delay = 1;
      wait_drained(100);
      if (second.head_cycle > first.head_cycle) model.fail("waiting packet did not land first");
      if (second.outcome != OUT_DROPPED && second.outcome != OUT_ERROR_DELIVERED)
        model.fail($sformatf("%s ended %s", second.name(), second.outcome.name()));
    end
  endtask

  // Acknowledgements come at delivery: behind a stopped sink only the packets read into the
  // output stage are acknowledged.
  task automatic test_acks();
    tb_packet sent[$];
    int early = 0;
    cfg.stall_limit = '0;
    sink_block = 1'b1;
    for (int n = 0; n < 12; n++) begin
      tb_packet p = make(1 + n % 2, n % NUM_CLASSES, 1 + n % 5);
      sent.push_back(p);
    end
    wait_cycles(300);
    foreach (sent[i]) begin
      if (sent[i].acks != 0 && sent[i].outcome == OUT_PENDING) early++;
    end
    $display("%0d of %0d packets acknowledged before the sink took them", early, sent.size());
    if (early > 5) model.fail("more packets acknowledged than the output stage holds");
    sink_block = 1'b0;
    for (int n = 0; n < 40; n++) void'(make(1 + n % 3, n % NUM_CLASSES, 1 + n % 13));
    wait_drained(200);
  endtask

  // Discard and delivery retire packets in one cycle at the decision and at the reader, and each
  // still gets its acknowledgement.
  task automatic test_acks_beside_decision();
    ready_percent = 90;
    for (int round = 0; round < 6; round++) begin
      for (int n = 0; n < 150; n++) begin
        tb_packet p = make($urandom_range(NODES - 1), $urandom_range(3), random_len(20));
        p.droppable = 1'b1;
      end
      wait_cycles($urandom_range(400, 100));
      cfg.port_enable[NODE_ID] = 1'b0;
      wait_cycles($urandom_range(200, 50));
      cfg.port_enable[NODE_ID] = 1'b1;
      wait_drained(100);
    end
    $display("%0d cycles with two acknowledgements queued", paired_acks);
    if (paired_acks == 0) model.fail("no decision retired a head beside a reader retirement");
  endtask

  // Without a stalled sink no stall event is counted, however long heads wait at admission.
  task automatic test_stall_only_sink();
    tb_packet slow;
    cfg.stall_limit = 300;
    ready_percent = 100;
    link_idle_percent = 90;
    for (int n = 0; n < 4; n++) begin
      slow = make(1 + n, n, MAX_FRAME_BYTES / KEEP_W);
      slow.earliest = 200 * n;
    end
    wait_drained(200);
    if (counters[CNT_STALL_EVENTS] != 0) model.fail("stall event without a stalled sink");
    link_idle_percent = 0;
    for (int n = 0; n < 200; n++) begin
      void'(make($urandom_range(NODES - 1), $urandom_range(3), random_len(40)));
    end
    wait_drained(400);
  endtask

  // A packet waits in its pages before discard starts (+at_entry=1) or during it. Its
  // predecessor lands during discard (+retire=1), when both are retired, or after the port has
  // left discard, when both are delivered in order.
  task automatic test_wait_discard();
    bit at_entry = 1'b0;
    bit retire = 1'b0;
    void'($value$plusargs("at_entry=%d", at_entry));
    void'($value$plusargs("retire=%d", retire));
    cfg.stall_limit = 64;
    ready_percent = 100;
    for (int k = 0; k < 8; k++) begin
      tb_packet first;
      tb_packet second;
      bit by_stall = k % 2;
      int unsigned src = 1 + k % 2;
      int unsigned cls = k % NUM_CLASSES;
      longint discards_before = counters[CNT_TX_DISCARDS];
      longint packets_before = counters[CNT_TX_PACKETS];
      longint stalls_before = counters[CNT_STALL_EVENTS];
      longint discards;
      longint packets;
      if (!at_entry) enter_discard(by_stall);
      first = make(src, cls, 1 + k % 6);
      first.force_escape = 0;
      first.delay = 1_000_000;
      first.droppable = retire;
      second = make(src, cls, 1 + (5 * k) % 8);
      second.force_escape = 1;
      second.delay = 1;
      second.droppable = retire;
      while (second.tail_cycle < 0 || u_dut.u_decide.waiting_q == '0) @(posedge clk);
      if (at_entry) begin
        if (u_dut.discard) model.fail($sformatf("round %0d: discard started early", k));
        enter_discard(by_stall);
      end else if (!u_dut.discard) begin
        model.fail($sformatf("round %0d: %s landed after discard", k, second.name()));
      end
      wait_cycles(20);
      if (retire) begin
        first.arrival = cycle;
        while (u_dut.u_decide.waiting_q != '0) @(posedge clk);
        wait_cycles(5);
        if (!u_dut.discard) model.fail($sformatf("round %0d: discard ended too early", k));
        leave_discard();
      end else begin
        leave_discard();
        first.arrival = cycle;
      end
      wait_drained(100);
      discards = counters[CNT_TX_DISCARDS] - discards_before;
      packets = counters[CNT_TX_PACKETS] - packets_before;
      if (counters[CNT_STALL_EVENTS] - stalls_before != by_stall)
        model.fail($sformatf("round %0d: %0d stall events", k,
                             counters[CNT_STALL_EVENTS] - stalls_before));
      if (retire && (first.outcome == OUT_DELIVERED || second.outcome == OUT_DELIVERED))
        model.fail($sformatf("round %0d: a packet of the pair appeared at the master port", k));
      if (!retire && (first.outcome != OUT_DELIVERED || second.outcome != OUT_DELIVERED))
        model.fail($sformatf("round %0d: pair not delivered", k));
      if (discards != (retire ? 2 : 0) + by_stall)
        model.fail($sformatf("round %0d: TX_DISCARDS rose by %0d", k, discards));
      if (packets != (retire ? 0 : 2))
        model.fail($sformatf("round %0d: TX_PACKETS rose by %0d", k, packets));
      $display("round %0d: pair %s, TX_DISCARDS +%0d, TX_PACKETS +%0d", k,
               retire ? "retired" : "delivered", discards, packets);
    end
  endtask

  // The error tail of a waiting packet lands one cycle before, in or after the cycle of its
  // promotion. The packet leaves error-marked with the flits it has, or is retired when its
  // tail came before its output started, and the flow goes on. The sweep runs three times
  // with the predecessor a cycle later each time, because the link carries one flit a cycle
  // and the tail and the predecessor's head cannot land together.
  task automatic test_late_error_tail();
    int offsets[$];
    bit hit[int];
    int unsigned retired = 0;
    cfg.stall_limit = '1;
    ready_percent = 100;
    for (int k = 0; k < 48; k++) begin
      tb_packet first;
      tb_packet second;
      tb_packet third;
      longint start;
      int unsigned promotions = promoted.size();
      start = cycle + 4;
      first = make(1, 0, 4);
      first.force_escape = 0;
      first.earliest = start;
      first.delay = 40 + k / 16;
      second = make(1, 0, 8);
      second.force_escape = 1;
      second.earliest = start;
      second.delay = 1;
      second.error_tail = 1'b1;
      second.flits = 3;
      second.fill();
      second.tail_earliest = start + 36 + k % 16;
      while (promoted.size() == promotions || second.tail_cycle < 0) @(posedge clk);
      offsets.push_back(int'(second.tail_cycle - promoted[$]));
      hit[int'(second.tail_cycle-promoted[$])] = 1'b1;
      third = make(1, 0, 1 + k % 4);
      third.delay = 1;
      wait_drained(100);
      if (first.outcome != OUT_DELIVERED)
        model.fail($sformatf("round %0d: %s ended %s", k, first.name(), first.outcome.name()));
      if (!(second.outcome inside {OUT_ERROR_DELIVERED, OUT_DROPPED}) || second.acks != 1)
        model.fail($sformatf("round %0d: %s ended %s with %0d acknowledgements", k, second.name(),
                             second.outcome.name(), second.acks));
      if (second.outcome == OUT_DROPPED) retired++;
      if (third.outcome != OUT_DELIVERED)
        model.fail($sformatf("round %0d: %s after the error tail ended %s", k, third.name(),
                             third.outcome.name()));
    end
    foreach (offsets[i]) $write("%0d ", offsets[i]);
    $display("= error tail on the link minus promotion, per round, %0d of 48 retired", retired);
    for (int d = -1; d <= 1; d++) begin
      if (!hit.exists(d)) model.fail($sformatf("relative timing %0d never reached", d));
    end
  endtask

  // A head ahead of its number is decided one cycle before, in or after the first cycle out
  // of discard. It waits as outside discard, its predecessor lands afterwards, and both are
  // delivered.
  task automatic test_wait_at_exit();
    bit hit[int];
    int offsets[$];
    ready_percent = 100;
    for (int k = 0; k < 16; k++) begin
      tb_packet first;
      tb_packet second;
      longint enable_at;
      longint discards_before = counters[CNT_TX_DISCARDS];
      longint packets_before = counters[CNT_TX_PACKETS];
      int offset;
      enter_discard(1'b0);
      first = make(1, 0, 2 + k);
      first.force_escape = 0;
      first.delay = 1_000_000;
      enable_at = cycle + 40;
      second = make(1, 0, 1 + k % 8);
      second.force_escape = 1;
      second.delay = 1;
      second.earliest = enable_at - 8 + k;
      while (cycle < enable_at) @(posedge clk);
      leave_discard();
      // the exit cycle is recorded by the sampling block at the edge that ends this wait
      @(posedge clk);
      while (!decided.exists(second.seq) || second.tail_cycle < 0) @(posedge clk);
      offset = int'(decided[second.seq] - discard_left);
      $display("round %0d: sent %0d landed %0d decided %0d, discard left at %0d", k,
               second.sent_cycle, second.head_cycle, decided[second.seq], discard_left);
      offsets.push_back(offset);
      hit[offset] = 1'b1;
      first.arrival = cycle;
      wait_drained(100);
      if (first.outcome != OUT_DELIVERED || second.outcome != OUT_DELIVERED)
        model.fail($sformatf("round %0d: pair not delivered", k));
      if (counters[CNT_TX_DISCARDS] != discards_before)
        model.fail($sformatf("round %0d: TX_DISCARDS rose by %0d", k,
                             counters[CNT_TX_DISCARDS] - discards_before));
      if (counters[CNT_TX_PACKETS] - packets_before != 2)
        model.fail($sformatf("round %0d: TX_PACKETS rose by %0d", k,
                             counters[CNT_TX_PACKETS] - packets_before));
      decided.delete(first.seq);
      decided.delete(second.seq);
    end
    foreach (offsets[i]) $write("%0d ", offsets[i]);
    $display("= decision of the waiting head minus the first cycle out of discard, per round");
    for (int d = -1; d <= 1; d++) begin
      if (!hit.exists(d)) model.fail($sformatf("relative timing %0d never reached", d));
    end
  endtask
