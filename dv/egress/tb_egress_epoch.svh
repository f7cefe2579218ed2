  // Flow epochs and packet numbers after a FLOW_RESET written without the fence.

  localparam int unsigned FLOW_BITS = $clog2(NODES * NUM_CLASSES);

  // expected number writes of one flow, each of which must move the number on
  int unsigned watched_flow = '1;
  int unsigned watched_last = 0;
  int unsigned watched_writes = 0;
  int unsigned watched_back = 0;

  always @(posedge clk) begin
    if (rst_n && running) begin
      if (cfg.flow_reset.valid && cfg.flow_reset.dest == NODE_W'(NODE_ID) &&
          tb_model::key(cfg.flow_reset.src, cfg.flow_reset.cls) == watched_flow)
        watched_last = 0;
      for (int b = 0; b < 2; b++) begin
        if (u_dut.u_decide.write_next[b].valid &&
            u_dut.u_decide.write_next[b].flow == FLOW_BITS'(watched_flow)) begin
          int unsigned step;
          step = (u_dut.u_decide.write_next[b].seq + (1 << SEQ_W) - watched_last) % (1 << SEQ_W);
          $display("cycle %0d: %s writes expected number %0d", cycle,
                   (b == 0) ? "decision" : "promotion", u_dut.u_decide.write_next[b].seq);
          if (step == 0 || step >= (1 << (SEQ_W - 1))) watched_back++;
          watched_last = u_dut.u_decide.write_next[b].seq;
          watched_writes++;
        end
      end
    end
  end

  // stale heads decided beside a promotion of their flow
  int unsigned stale_beside_promotion = 0;

  always @(posedge clk) begin
    if (rst_n && running && u_dut.u_decide.take && u_dut.u_decide.stale &&
        u_dut.u_decide.promote_valid_q &&
        u_dut.u_decide.promote_flow_q == u_dut.u_decide.flow)
      stale_beside_promotion++;
  end

  task automatic expect_protocol(int unsigned reports_start, int unsigned src, int unsigned cls,
                                 string what);
    if (protocol_reports == reports_start) model.fail($sformatf("%s: no PROTOCOL report", what));
    else if (protocol_detail[DETAIL_W-1:4] != {8'(src), 4'(cls)})
      model.fail($sformatf("%s: PROTOCOL detail %04h", what, protocol_detail));
  endtask

  // A FLOW_RESET of the flow without the fence, as the model sees it.
  task automatic reset_unfenced(int unsigned src, int unsigned cls);
    flow_record(src, cls, 1'b0);
    model.next_seq[tb_model::key(src, cls)] = 0;
    model.loose_acks[tb_model::key(src, cls)] = 1'b1;
    watched_flow = tb_model::key(src, cls);
    watched_last = 0;
  endtask

  // An old packet 1 waits beside the new packet 1 after a FLOW_RESET without the fence, with
  // the epoch of the new numbering, as after two resets. Only one of the two may be appended,
  // the expected number must never move back, and the new packet 3 must be delivered. With
  // +no_dup=1 the old packet is numbered 40 and never becomes expected.
  task automatic test_duplicate_number();
    bit no_dup = 1'b0;
    int unsigned flow_key;
    int unsigned reports_before;
    int stale_index;
    tb_packet p;
    tb_packet stale;
    tb_packet first;
    tb_packet second;
    tb_packet third;
    tb_packet fourth;
    tb_packet later[$];
    void'($value$plusargs("no_dup=%d", no_dup));
    cfg.stall_limit = '1;
    ready_percent = 100;
    flow_key = tb_model::key(1, 0);

    // a word of the flow before the reset
    p = make(1, 0, 2);
    p.delay = 1;
    wait_drained(40);

    reset_unfenced(1, 0);
    reports_before = protocol_reports;

    // old packet 1 and new packets 1 and 2 land while the new packet 0 is held
    stale = make(1, 0, 1);
    stale.seq_skip = no_dup ? 40 : 1;
    stale.seq_keep = 1'b1;
    stale.force_escape = 1;
    stale.delay = 1;
    stale.droppable = 1'b1;
    first = make(1, 0, 1);
    first.force_escape = 0;
    first.delay = 300;
    first.droppable = 1'b1;
    second = make(1, 0, 1);
    second.force_escape = 1;
    second.delay = 1;
    second.droppable = 1'b1;
    third = make(1, 0, 1);
    third.force_escape = 1;
    third.delay = 1;
    third.droppable = 1'b1;

    // The two packets numbered 1 carry the same frame, and the old one is listed last, so the
    // scoreboard takes either of the two.
    stale.data = second.data;
    stale.last_bytes = second.last_bytes;
    while (third.sent_cycle == 0) @(posedge clk);
    stale_index = -1;
    foreach (model.flow[flow_key][i]) if (model.flow[flow_key][i] == stale) stale_index = i;
    if (stale_index < 0) model.fail("old packet not sent");
    else begin
      model.flow[flow_key].delete(stale_index);
      model.flow[flow_key].push_back(stale);
    end
    wait_drained(100);
    $display("old packet %s, new packets %s, %s, %s", stale.outcome.name(), first.outcome.name(),
             second.outcome.name(), third.outcome.name());

    // the next packet of the flow
    fourth = make(1, 0, 1);
    fourth.force_escape = 0;
    fourth.delay = 1;
    fourth.droppable = 1'b1;
    for (int n = 0; n < 4; n++) void'(make(3, 1, random_len(12)));
    wait_drained(2000);
    if (fourth.outcome == OUT_PENDING)
      model.fail($sformatf("%s still waits 2,000 cycles after the flow went quiet", fourth.name()));
    if (watched_back != 0)
      model.fail($sformatf("expected number of flow 1/0 moved back %0d times", watched_back));
    if (!no_dup) begin
      if (first.outcome != OUT_DELIVERED || third.outcome != OUT_DELIVERED)
        model.fail($sformatf("new packets 0 and 2 ended as %s and %s", first.outcome.name(),
                             third.outcome.name()));
      expect_protocol(reports_before, 1, 0, "second packet numbered 1");
    end
    watched_flow = '1;

    // the whole procedure then restarts the flow
    flow_reset(1, 0);
    model.loose_acks[flow_key] = 1'b0;
    for (int n = 0; n < 6; n++) later.push_back(make(1, 0, random_len(12)));
    wait_drained(100);
    foreach (later[i]) begin
      if (later[i].outcome != OUT_DELIVERED)
        model.fail($sformatf("%s ended as %s after the reset", later[i].name(),
                             later[i].outcome.name()));
    end
  endtask

  // Packets sent before a FLOW_RESET without the fence land after it, one with the number the
  // new numbering expects and one ahead of it. Both are retired at their decision with their
  // acknowledgement and PROTOCOL, and the new packets are delivered in order.
  task automatic test_stale_head();
    int unsigned flow_key;
    int unsigned reports_before;
    bit epoch_before;
    tb_packet old[$];
    tb_packet fresh[$];
    tb_packet later[$];
    cfg.stall_limit = '1;
    ready_percent = 100;
    ack_ready_percent = 100;
    flow_key = tb_model::key(1, 0);
    epoch_before = model.epoch[flow_key];

    // old packets 0 and 1 are delivered, 2 and 3 stay in the network
    for (int n = 0; n < 4; n++) begin
      tb_packet p = make(1, 0, 1 + $urandom_range(3));
      p.force_escape = 0;
      p.delay = (n < 2) ? 1 : 400;
      p.droppable = (n >= 2);
      old.push_back(p);
    end
    while (old[3].sent_cycle == 0) @(posedge clk);
    wait_cycles(60);

    reset_unfenced(1, 0);
    reports_before = protocol_reports;

    // new 0 and 1 at once, new 2 held past the old packets, new 3 and 4 waiting for it
    for (int n = 0; n < 5; n++) begin
      tb_packet p = make(1, 0, 1 + $urandom_range(3));
      p.force_escape = (n == 2) ? 0 : 1;
      p.delay = (n == 2) ? 600 : 1;
      fresh.push_back(p);
    end
    for (int n = 0; n < 4; n++) void'(make(3, 1, random_len(12)));
    wait_drained(200);

    for (int n = 2; n < 4; n++) begin
      if (old[n].epoch != epoch_before) model.fail($sformatf("%s sent in the new epoch",
                                                             old[n].name()));
      if (old[n].outcome == OUT_DELIVERED)
        model.fail($sformatf("stale %s delivered", old[n].name()));
      if (old[n].ack_cycle < 0 || old[n].ack_cycle - old[n].head_cycle > 100)
        model.fail($sformatf("stale %s landed at %0d and was acknowledged at %0d", old[n].name(),
                             old[n].head_cycle, old[n].ack_cycle));
      if (old[n].head_cycle >= fresh[2].head_cycle)
        model.fail($sformatf("stale %s landed after the new packet 2", old[n].name()));
    end
    foreach (fresh[i]) begin
      if (fresh[i].epoch == epoch_before)
        model.fail($sformatf("%s sent in the old epoch", fresh[i].name()));
      if (fresh[i].outcome != OUT_DELIVERED)
        model.fail($sformatf("%s ended as %s", fresh[i].name(), fresh[i].outcome.name()));
    end
    if (protocol_reports - reports_before < 2)
      model.fail($sformatf("%0d PROTOCOL reports for two stale heads",
                           protocol_reports - reports_before));
    expect_protocol(reports_before, 1, 0, "stale heads");
    if (watched_back != 0)
      model.fail($sformatf("expected number of flow 1/0 moved back %0d times", watched_back));
    watched_flow = '1;

    flow_reset(1, 0);
    model.loose_acks[flow_key] = 1'b0;
    for (int n = 0; n < 6; n++) later.push_back(make(1, 0, random_len(12)));
    wait_drained(100);
    foreach (later[i]) begin
      if (later[i].outcome != OUT_DELIVERED)
        model.fail($sformatf("%s ended as %s after the reset", later[i].name(),
                             later[i].outcome.name()));
    end
  endtask

  // A stale head lands beside the new packet 0 of its flow while the new packets 1 to 3 wait,
  // so that it is decided during their promotions, at offsets from two cycles ahead to five
  // behind. Its number is one of the waiting ones, the expected one or one ahead.
  task automatic test_stale_beside_promotion();
    int unsigned flow_key;
    int unsigned reports_before;
    int unsigned trials = 0;
    flow_key = tb_model::key(1, 0);
    cfg.stall_limit = '1;
    ready_percent = 100;
    ack_ready_percent = 100;
    for (int offset = -2; offset <= 5; offset++) begin
      for (int target = 0; target < 5; target++) begin
        tb_packet fresh[$];
        tb_packet stale;
        reset_unfenced(1, 0);
        reports_before = protocol_reports;
        for (int n = 0; n < 4; n++) begin
          tb_packet p = make(1, 0, 1);
          p.force_escape = (n == 0) ? 0 : 1;
          p.delay = (n == 0) ? 60 : 1;
          fresh.push_back(p);
        end
        stale = make(1, 0, 1);
        stale.force_epoch = !model.epoch[flow_key];
        stale.seq_skip = (target + (1 << SEQ_W) - 4) % (1 << SEQ_W);
        stale.seq_keep = 1'b1;
        stale.force_escape = 0;
        stale.delay = 56 + offset;
        stale.droppable = 1'b1;
        wait_drained(60);
        foreach (fresh[i]) begin
          if (fresh[i].outcome != OUT_DELIVERED)
            model.fail($sformatf("offset %0d: %s ended as %s", offset, fresh[i].name(),
                                 fresh[i].outcome.name()));
        end
        if (stale.outcome != OUT_PENDING || stale.acks != 1)
          model.fail($sformatf("offset %0d: stale %s ended as %s with %0d acks", offset,
                               stale.name(), stale.outcome.name(), stale.acks));
        expect_protocol(reports_before, 1, 0, $sformatf("offset %0d stale head", offset));
        if (watched_back != 0)
          model.fail($sformatf("offset %0d: expected number moved back", offset));
        trials++;
      end
    end
    watched_flow = '1;
    $display("%0d trials, %0d stale heads decided beside a promotion of their flow", trials,
             stale_beside_promotion);
    if (stale_beside_promotion == 0) model.fail("no stale head met a promotion of its flow");
  endtask

  // A FLOW_RESET without the fence is written so that it takes effect in the decision cycle
  // of a head of the flow. That head is checked against the epoch and numbering from before
  // the reset, so the head in sequence is delivered, and the flow starts again from number 0.
  // With +before=1 the reset takes effect in the cycle before the decision, so the head is
  // stale, and is retired with PROTOCOL.
  task automatic test_reset_at_decision();
    bit early = 1'b0;
    int unsigned flow_key;
    int unsigned hits = 0;
    void'($value$plusargs("before=%d", early));
    flow_key = tb_model::key(1, 0);
    cfg.stall_limit = '1;
    ready_percent = 100;
    for (int trial = 0; trial < 8; trial++) begin
      int unsigned reports_before;
      tb_packet last;
      tb_packet after[$];
      for (int n = 0; n < 3; n++) begin
        last = make(1, 0, 1 + $urandom_range(3));
        last.force_escape = 1;
        last.delay = 1;
        last.droppable = early;
      end
      reports_before = protocol_reports;

      // reset in the cycle the last head is selected or decided
      forever begin
        @(negedge clk);
        if (last.sent_cycle == 0) continue;
        if (early && u_dut.u_decide.select_load && u_dut.u_decide.select_next &&
            u_dut.u_decide.select_flow == FLOW_BITS'(flow_key) &&
            u_dut.u_decide.select_hdr.seq == SEQ_W'(last.seq))
          break;
        if (!early && u_dut.u_decide.take && u_dut.u_decide.flow == FLOW_BITS'(flow_key) &&
            u_dut.u_decide.hdr_q.seq == SEQ_W'(last.seq))
          break;
      end
      cfg.flow_reset = '{valid: 1'b1, src: NODE_W'(1), dest: NODE_W'(NODE_ID), cls: '0,
                         fence: 1'b0};
      model.next_seq[flow_key] = 0;
      model.epoch[flow_key] ^= 1'b1;
      model.loose_acks[flow_key] = 1'b1;
      if (!early && u_dut.u_decide.in_sequence) hits++;
      @(negedge clk);
      cfg.flow_reset = '0;
      if (early && u_dut.u_decide.take && u_dut.u_decide.stale) hits++;
      for (int n = 0; n < 3; n++) after.push_back(make(1, 0, 1 + $urandom_range(3)));
      wait_drained(60);
      if (early) begin
        if (last.outcome == OUT_DELIVERED)
          model.fail($sformatf("trial %0d: %s decided after the reset delivered", trial,
                               last.name()));
        expect_protocol(reports_before, 1, 0, $sformatf("trial %0d stale head", trial));
      end else if (last.outcome != OUT_DELIVERED) begin
        model.fail($sformatf("trial %0d: %s decided in the reset cycle ended as %s", trial,
                             last.name(), last.outcome.name()));
      end
      foreach (after[i]) begin
        if (after[i].outcome != OUT_DELIVERED)
          model.fail($sformatf("trial %0d: %s ended as %s", trial, after[i].name(),
                               after[i].outcome.name()));
      end
    end
    if (hits == 0) model.fail("no head met the reset in the cycle under test");
    $display("%0d of 8 trials met the reset in the cycle under test", hits);
  endtask
