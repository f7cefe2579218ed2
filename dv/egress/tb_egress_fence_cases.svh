  // Flow 2/1 loses its expected number word while its open packet waits in the ready queue
  // behind a stopped sink, and flow 4/2 loses it while the port is disabled. Both flows are reset at
  // the end and must deliver again from number 0.
  task automatic test_fence_cases();
    int unsigned queued_key;
    int unsigned disabled_key;
    tb_packet p;
    tb_packet ahead;
    tb_packet queued;
    tb_packet reserved;
    tb_packet retired[$];
    tb_packet later[$];
    longint discards_before;
    int unsigned reports_before;
    int unsigned fence_drops_before;
    int unsigned pairs_before;
    int unsigned drops_before;
    queued_key = tb_model::key(2, 1);
    disabled_key = tb_model::key(4, 2);

    // both flows write their expected numbers once
    void'(make(2, 1, 3));
    void'(make(4, 2, 3));
    wait_drained(60);

    // open packet of the flow held in the ready queue behind a packet of flow 3/1
    sink_block = 1'b1;
    ahead = make(3, 1, 20);
    queued = make(2, 1, 12);
    wait_drained(40);
    if (queued.head_cycle < 0) model.fail("open packet of 2/1 did not land");

    damage_expected(queued_key);
    model.loose_acks[queued_key] = 1'b1;
    discards_before = counters[CNT_TX_DISCARDS];
    reports_before = fence_reports.size();
    reserved = make(2, 1, 2);
    reserved.force_escape = 1;
    reserved.droppable = 1'b1;
    wait_drained(40);
    if (reserved.acks != 1)
      model.fail($sformatf("%s acknowledged %0d times before the sink returned", reserved.name(),
                           reserved.acks));
    sink_block = 1'b0;
    wait_drained(100);

    if (ahead.outcome != OUT_DELIVERED || queued.outcome != OUT_DELIVERED)
      model.fail($sformatf("%s ended as %s and %s as %s", ahead.name(), ahead.outcome.name(),
                           queued.name(), queued.outcome.name()));
    if (reserved.first_beat_cycle >= 0) model.fail("fenced packet reached the port");
    if (counters[CNT_TX_DISCARDS] - discards_before != 1)
      model.fail($sformatf("TX_DISCARDS rose by %0d for one fenced packet",
                           counters[CNT_TX_DISCARDS] - discards_before));
    if (fence_reports.size() != reports_before + 1 ||
        fence_reports[reports_before] != {8'd2, 4'd1, 1'b1, 3'd4})
      model.fail($sformatf("%0d FLOW_FENCED reports for 2/1", fence_reports.size() -
                           reports_before));

    // head of 4/2 decided while the port is disabled
    cfg.port_enable[NODE_ID] = 1'b0;
    while (!u_dut.discard) @(posedge clk);
    damage_expected(disabled_key);
    model.loose_acks[disabled_key] = 1'b1;
    discards_before = counters[CNT_TX_DISCARDS];
    reports_before = fence_reports.size();
    fence_drops_before = fence_drop_reports.size();
    pairs_before = fence_pairs;
    p = make(4, 2, 3);
    p.force_escape = 1;
    p.droppable = 1'b1;
    retired.push_back(p);
    wait_drained(40);
    if (fence_reports.size() != reports_before + 1 ||
        fence_reports[reports_before] != {8'd4, 4'd2, 1'b1, 3'd4})
      model.fail($sformatf("%0d FLOW_FENCED reports for 4/2 in discard", fence_reports.size() -
                           reports_before));
    // the start reports the drop of its head, so later drops are counted from here
    drops_before = flow_drop_reports[disabled_key];
    p = make(4, 2, 5);
    p.droppable = 1'b1;
    retired.push_back(p);
    wait_drained(40);
    cfg.port_enable[NODE_ID] = 1'b1;
    while (u_dut.discard) @(posedge clk);

    // the fence outlives the discard period
    for (int n = 0; n < 6; n++) begin
      p = make(4, 2, random_len(8));
      if (n % 3 == 2) p.force_escape = 1;
      p.droppable = 1'b1;
      retired.push_back(p);
      void'(make(3, 1, random_len(12)));
      wait_drained(40);
    end
    foreach (retired[i]) begin
      if (retired[i].first_beat_cycle >= 0)
        model.fail($sformatf("fenced %s reached the port", retired[i].name()));
      if (retired[i].acks != 1)
        model.fail($sformatf("fenced %s acknowledged %0d times", retired[i].name(), retired[i].acks));
    end
    if (counters[CNT_TX_DISCARDS] - discards_before != retired.size())
      model.fail($sformatf("TX_DISCARDS rose by %0d for %0d fenced packets",
                           counters[CNT_TX_DISCARDS] - discards_before, retired.size()));
    if (fence_reports.size() != reports_before + 1) model.fail("4/2 fence reported again");
    check_fence_drops("fence_cases 4/2", 4, 2, fence_drops_before, pairs_before, drops_before,
                      retired.size() - 1);

    // both flows restart at number 0 in every mode
    model.loose_acks[queued_key] = 1'b0;
    model.loose_acks[disabled_key] = 1'b0;
    flow_reset(2, 1);
    flow_reset(4, 2);
    for (int n = 0; n < 4; n++) begin
      p = make(2, 1, 2);
      later.push_back(p);
      p = make(4, 2, 2);
      later.push_back(p);
      wait_drained(40);
    end
    foreach (later[i]) begin
      if (later[i].outcome != OUT_DELIVERED)
        model.fail($sformatf("%s ended as %s after the reset", later[i].name(),
                             later[i].outcome.name()));
      if (later[i].seq != i / 2)
        model.fail($sformatf("%s numbered %0d after the reset", later[i].name(), later[i].seq));
    end
    if (protocol_reports != 0) model.fail("PROTOCOL reported");
    $display("fence_cases: %0d packets retired by the fences, %0d delivered after the resets",
             retired.size() + 1, later.size());
  endtask

  // A head of 2/1 that finds its expected number lost is decided at offsets around
  // the stall event of a sink stopped behind flow 3/1. Where both fall in one cycle the fence
  // start is counted as a figure, because the egress raises one event per cycle.
  int unsigned fence_beside_stall = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_decide.fence_start && u_dut.stall_event) fence_beside_stall++;
  end

  task automatic test_fence_stall();
    int unsigned fenced_key;
    int unsigned met_rounds = 0;
    tb_packet p;
    fenced_key = tb_model::key(2, 1);
    cfg.stall_limit = 40;

    for (int offset = -6; offset <= 6; offset++) begin
      tb_packet blocker;
      tb_packet reserved;
      int unsigned met_before;
      int unsigned reports_before;
      int unsigned drops_before;
      int unsigned fence_drops_before;
      int unsigned pairs_before;

      // the flow writes its expected number before the damage
      void'(make(2, 1, 2));
      wait_drained(40);
      damage_expected(fenced_key);
      model.loose_acks[fenced_key] = 1'b1;
      met_before = fence_beside_stall;
      reports_before = fence_reports.size();

      sink_block = 1'b1;
      blocker = make(3, 1, 4);
      blocker.delay = 1;
      blocker.droppable = 1'b1;
      reserved = make(2, 1, 2);
      reserved.force_escape = 1;
      reserved.delay = 40 + offset;
      reserved.droppable = 1'b1;
      while (!u_dut.discard) @(posedge clk);
      wait_drained(40);
      sink_block = 1'b0;
      while (u_dut.discard) @(posedge clk);

      // A later packet of the flow is retired by the fence and reports it, so a start that
      // was not captured is made good.
      drops_before = flow_drop_reports[fenced_key];
      fence_drops_before = fence_drop_reports.size();
      pairs_before = fence_pairs;
      p = make(2, 1, 2);
      p.droppable = 1'b1;
      wait_drained(60);
      if (reserved.first_beat_cycle >= 0 || p.first_beat_cycle >= 0)
        model.fail($sformatf("offset %0d: a fenced packet reached the port", offset));
      check_fence_drops($sformatf("fence_stall offset %0d", offset), 2, 1, fence_drops_before,
                        pairs_before, drops_before, 1);
      if (fence_beside_stall != met_before) met_rounds++;
      if (fence_reports.size() != reports_before + 1) begin
        model.fail($sformatf("offset %0d: %0d FLOW_FENCED reports", offset,
                             fence_reports.size() - reports_before));
      end

      model.loose_acks[fenced_key] = 1'b0;
      flow_reset(2, 1);
    end
    $display("fence_stall: fence start beside the stall event in %0d rounds", met_rounds);
  endtask

  // fence starts with packets of the flow waiting
  int unsigned fence_flushes = 0;

  always @(posedge clk) begin
    if (rst_n && running && u_dut.u_decide.fence_start && (u_dut.u_decide.fence_match != '0))
      fence_flushes++;
  end

  // Flow 5/1 loses its expected number word while its packet 1 waits for packet 0, which is held
  // on the adaptive VC. Packet 2 finds the word lost and starts the fence, which must retire the
  // waiting packet with it, and packet 0 is retired as it lands. The flow is then reset and
  // delivers again from number 0.
  task automatic test_fence_waiting();
    int unsigned flow_key;
    longint discards_before;
    int unsigned reports_before;
    tb_packet held;
    tb_packet waiting;
    tb_packet finder;
    tb_packet later[$];
    cfg.stall_limit = '1;
    ready_percent = 100;
    flow_key = tb_model::key(5, 1);

    // the flow writes its expected number once
    void'(make(5, 1, 3));
    wait_drained(60);

    held = make(5, 1, 4);
    held.force_escape = 0;
    held.delay = 400;
    held.droppable = 1'b1;
    waiting = make(5, 1, 6);
    waiting.force_escape = 1;
    waiting.delay = 1;
    waiting.droppable = 1'b1;
    while (waiting.head_cycle < 0) @(posedge clk);
    wait_cycles(4);
    if (held.head_cycle >= 0) model.fail("packet 0 of 5/1 landed before packet 1");

    damage_expected(flow_key);
    model.loose_acks[flow_key] = 1'b1;
    discards_before = counters[CNT_TX_DISCARDS];
    reports_before = fence_reports.size();
    finder = make(5, 1, 2);
    finder.force_escape = 1;
    finder.delay = 1;
    finder.droppable = 1'b1;
    wait_drained(600);

    if (fence_flushes == 0) model.fail("the fence of 5/1 found no waiting packet");
    if (held.outcome == OUT_DELIVERED || waiting.outcome == OUT_DELIVERED ||
        finder.outcome == OUT_DELIVERED)
      model.fail($sformatf("a packet of the fenced flow was delivered: %s %s %s", held.outcome.name(),
                           waiting.outcome.name(), finder.outcome.name()));
    if (counters[CNT_TX_DISCARDS] - discards_before != 3)
      model.fail($sformatf("TX_DISCARDS rose by %0d for three fenced packets",
                           counters[CNT_TX_DISCARDS] - discards_before));
    if (fence_reports.size() == reports_before) model.fail("no FLOW_FENCED report for 5/1");

    // the whole procedure restarts the flow
    flow_reset(5, 1);
    model.loose_acks[flow_key] = 1'b0;
    for (int n = 0; n < 6; n++) later.push_back(make(5, 1, random_len(12)));
    wait_drained(200);
    foreach (later[i])
      if (later[i].outcome != OUT_DELIVERED)
        model.fail($sformatf("%s ended as %s after the reset", later[i].name(), later[i].outcome.name()));
  endtask
