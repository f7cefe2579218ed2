  // Both copies of one expected number word get two flipped bits, so the next read that takes
  // the word from RAM finds it lost.
  localparam int unsigned EXPECTED_CODE_W = SEQ_W + secded_check_w(SEQ_W);

  function automatic logic [EXPECTED_CODE_W-1:0] two_code_bits();
    int unsigned first;
    int unsigned second;
    first  = $urandom_range(EXPECTED_CODE_W - 1);
    second = $urandom_range(EXPECTED_CODE_W - 2);
    if (second >= first) second++;
    return (EXPECTED_CODE_W'(1) << first) | (EXPECTED_CODE_W'(1) << second);
  endfunction

  // the word is damaged in the bank that holds its newest value
  task automatic damage_expected(int unsigned flow);
    if (u_dut.u_decide.bank_q[flow]) begin
      u_dut.u_decide.gen_bank[1].u_expected.gen_copy[0].u_ram.memory[flow] ^= two_code_bits();
      u_dut.u_decide.gen_bank[1].u_expected.gen_copy[1].u_ram.memory[flow] ^= two_code_bits();
    end else begin
      u_dut.u_decide.gen_bank[0].u_expected.gen_copy[0].u_ram.memory[flow] ^= two_code_bits();
      u_dut.u_decide.gen_bank[0].u_expected.gen_copy[1].u_ram.memory[flow] ^= two_code_bits();
    end
    table_damage++;
    lost_expected[flow] = 1'b1;
  endtask

  // A lost expected number counts at every head decision that reads it, until its flow is reset.
  bit lost_expected[MAX_NODES*NUM_CLASSES];

  always @(posedge clk) begin
    if (rst_n && running && u_dut.u_decide.take && u_dut.u_decide.from_ram &&
        lost_expected[u_dut.u_decide.flow])
      expect_uncorrected++;
  end

  // Two fenced retirements, or one beside a fence start, in one cycle are captured as one
  // event, so the report counts allow for them.
  int unsigned fence_pairs = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.reader_fenced && (u_dut.decide_fenced || u_dut.fence_start)) fence_pairs++;
  end

  // every packet retired for a fenced flow after the start reports the fence, named by flow
  task automatic check_fence_drops(string what, int unsigned src, int unsigned cls,
                                   int unsigned reports_before, int unsigned pairs_before,
                                   int unsigned drops_before, int unsigned retired);
    int unsigned reports;
    reports = fence_drop_reports.size() - reports_before;
    if (reports + (fence_pairs - pairs_before) != retired)
      model.fail($sformatf("%s: %0d FLOW_FENCED reports without the start bit and %0d shared cycles for %0d retired packets",
                           what, reports, fence_pairs - pairs_before, retired));
    for (int i = reports_before; i < fence_drop_reports.size(); i++) begin
      if (fence_drop_reports[i] != {8'(src), 4'(cls), 4'd0})
        model.fail($sformatf("%s: FLOW_FENCED detail %h", what, fence_drop_reports[i]));
    end
    if (flow_drop_reports[tb_model::key(src, cls)] != drops_before)
      model.fail($sformatf("%s: %0d drop reports for the fenced flow", what,
                           flow_drop_reports[tb_model::key(src, cls)] - drops_before));
  endtask

  // The FLOW_FENCE of the procedure reaches the egress as a record with the valid bit low. The
  // flows of these tests are drained before it, as step 3 requires.
  task automatic flow_record(int unsigned src, int unsigned cls, bit fence);
    @(posedge clk);
    cfg.flow_reset <= '{valid: !fence, src: NODE_W'(src), dest: NODE_W'(NODE_ID),
                        cls: CLASS_W'(cls), fence: fence};
    if (!fence) model.epoch[tb_model::key(src, cls)] ^= 1'b1;
    @(posedge clk);
    cfg.flow_reset <= '0;
  endtask

  task automatic flow_reset(int unsigned src, int unsigned cls);
    flow_record(src, cls, 1'b1);
    wait_cycles(2);
    flow_record(src, cls, 1'b0);
    model.next_seq[tb_model::key(src, cls)] = 0;
    lost_expected[(src % NODES) * NUM_CLASSES + cls] = 1'b0;
    wait_cycles(4);
  endtask

  // A FLOW_RESET of flow 1/0 without the fence, after which an open or ordered head of that
  // flow arrives with a number from before the reset. Its outcome is free, so the checker
  // must let it pass, while flows 3/1 and 4/2 keep their delivery. The flow is then reset by
  // the whole procedure and must be delivered in sequence from number 0 with the checks in
  // force. With +no_reset=1 the head meets no reset, and with +stale_after_fence=1 one more
  // such head comes after the reset of the procedure, and in both the checker must stop the
  // run.
  task automatic test_unfenced_reset();
    bit no_reset = 1'b0;
    bit stale_after_fence = 1'b0;
    int unsigned flow_key;
    int unsigned reports_before;
    tb_packet p;
    tb_packet others[$];
    tb_packet later[$];
    void'($value$plusargs("no_reset=%d", no_reset));
    void'($value$plusargs("stale_after_fence=%d", stale_after_fence));
    cfg.stall_limit = '1;
    ready_percent = 100;
    flow_key = tb_model::key(1, 0);
    for (int round = 0; round < 4; round++) begin
      tb_packet stale;
      p = make(1, 0, 1 + round % 3);
      p.delay = 1;
      p.droppable = (round != 0);
      for (int n = 0; n < 4; n++) begin
        others.push_back(make(3, 1, random_len(12)));
        others.push_back(make(4, 2, random_len(12)));
      end
      wait_drained(40);
      reports_before = protocol_reports;

      // both ends restart the flow, and a packet numbered before the reset comes after it
      if (!no_reset) begin
        flow_record(1, 0, 1'b0);
        model.next_seq[flow_key] = 0;
        model.loose_acks[flow_key] = 1'b1;
      end
      stale = make(1, 0, 1 + round % 2);
      stale.force_escape = 1;
      stale.seq_skip = 40 + round;
      stale.seq_keep = 1'b1;
      stale.delay = 1;
      stale.droppable = 1'b1;
      for (int n = 0; n < 2; n++) begin
        p = make(1, 0, random_len(6));
        p.droppable = 1'b1;
        others.push_back(make(3, 1, random_len(12)));
        others.push_back(make(4, 2, random_len(12)));
      end
      wait_drained(60);
      if (protocol_reports != reports_before &&
          protocol_detail[DETAIL_W-1:4] != {8'(stale.src), 4'(stale.cls)})
        model.fail($sformatf("round %0d: PROTOCOL detail %04h after the reset of flow 1/0", round,
                             protocol_detail));
      $display("round %0d: %s after the reset, %0d protocol reports", round, stale.name(),
               protocol_reports - reports_before);
      if (stale_after_fence) break;
    end

    // the whole procedure restarts the flow at number 0 with every check in force, and retires
    // the packets from before the reset that still wait
    flow_reset(1, 0);
    model.loose_acks[flow_key] = 1'b0;
    reports_before = protocol_reports;
    if (stale_after_fence) begin
      p = make(1, 0, 1);
      p.seq_skip = 5;
      p.droppable = 1'b1;
    end
    for (int n = 0; n < 12; n++) begin
      p = make(1, 0, random_len(12));
      later.push_back(p);
      others.push_back(make(3, 1, random_len(12)));
    end
    wait_drained(100);
    foreach (later[i]) begin
      if (later[i].outcome != OUT_DELIVERED)
        model.fail($sformatf("%s ended as %s after the reset", later[i].name(),
                             later[i].outcome.name()));
      if (!stale_after_fence && later[i].seq != i)
        model.fail($sformatf("%s numbered after the reset", later[i].name()));
    end
    foreach (others[i]) begin
      if (others[i].outcome != OUT_DELIVERED)
        model.fail($sformatf("%s ended as %s", others[i].name(), others[i].outcome.name()));
    end
    if (protocol_reports != reports_before) model.fail("PROTOCOL reported after the procedure");
  endtask

  function automatic void expect_retired(tb_packet p);
    if (p.outcome != OUT_PENDING || p.first_beat_cycle >= 0)
      model.fail($sformatf("fenced %s reached the master port", p.name()));
    if (p.acks != 1)
      model.fail($sformatf("fenced %s acknowledged %0d times", p.name(), p.acks));
  endfunction

  // Flow 2/1 is fenced at the decision of an ordered head whose open predecessor is still in
  // flight, and later packets of the flow are retired while flow 3/1 runs beside it. A reset
  // then restarts the flow at number 0.
  task automatic test_fence();
    int unsigned fenced_key;
    int unsigned other_key;
    tb_packet p;
    tb_packet predecessor;
    tb_packet fenced[$];
    tb_packet later[$];
    longint discards_before;
    int unsigned drops_before;
    int unsigned fence_drops_before;
    int unsigned pairs_before;
    int unsigned rounds = 3;
    void'($value$plusargs("rounds=%d", rounds));
    fenced_key = tb_model::key(2, 1);
    other_key = tb_model::key(3, 1);

    // one packet of each flow writes its expected number
    p = make(2, 1, 3);
    void'(make(3, 1, 5));
    wait_drained(60);
    if (p.outcome != OUT_DELIVERED) model.fail($sformatf("%s not delivered", p.name()));

    // ordered head decided while its predecessor is on its way
    damage_expected(fenced_key);
    model.loose_acks[fenced_key] = 1'b1;
    discards_before = counters[CNT_TX_DISCARDS];
    drops_before = flow_drop_reports[fenced_key];
    fence_drops_before = fence_drop_reports.size();
    pairs_before = fence_pairs;
    predecessor = make(2, 1, 6);
    predecessor.delay = 200;
    predecessor.droppable = 1'b1;
    fenced.push_back(predecessor);
    p = make(2, 1, 2);
    p.force_escape = 1;
    p.delay = 1;
    p.droppable = 1'b1;
    fenced.push_back(p);
    for (int n = 0; n < 4; n++) void'(make(3, 1, random_len(20)));
    wait_drained(100);
    if (fence_reports.size() != 1 || fence_reports[0] != {8'd2, 4'd1, 1'b1, 3'd4}) begin
      model.fail($sformatf("%0d FLOW_FENCED reports, the first %h", fence_reports.size(),
                           (fence_reports.size() != 0) ? fence_reports[0] : 16'h0));
    end
    if (p.head_cycle > predecessor.head_cycle) model.fail("ordered head did not land first");

    // later packets of the fenced flow, one straight off the link into an idle port, one long,
    // and others on the escape path
    for (int unsigned round = 0; round < rounds; round++) begin
      p = make(2, 1, 1);
      p.droppable = 1'b1;
      fenced.push_back(p);
      wait_drained(40);
      p = make(2, 1, 40);
      p.droppable = 1'b1;
      fenced.push_back(p);
      p = make(2, 1, 3);
      p.force_escape = 1;
      p.droppable = 1'b1;
      fenced.push_back(p);
      for (int n = 0; n < 6; n++) begin
        p = make(2, 1, random_len(12));
        p.droppable = 1'b1;
        fenced.push_back(p);
        void'(make(3, 1, random_len(12)));
        void'(make(n % 2, n % NUM_CLASSES, random_len(12)));
      end
      wait_drained(100);
    end
    foreach (fenced[i]) expect_retired(fenced[i]);
    if (counters[CNT_TX_DISCARDS] - discards_before != fenced.size())
      model.fail($sformatf("TX_DISCARDS counted %0d of %0d fenced packets",
                           counters[CNT_TX_DISCARDS] - discards_before, fenced.size()));
    check_fence_drops("fence", 2, 1, fence_drops_before, pairs_before, drops_before,
                      fenced.size() - 1);
    if (fence_reports.size() != 1) model.fail("fence reported more than once");
    if (protocol_reports != 0) model.fail("PROTOCOL reported for the fenced flow");

    // the reset restarts the flow, which is delivered again from number 0
    model.loose_acks[fenced_key] = 1'b0;
    flow_reset(2, 1);
    for (int n = 0; n < 12; n++) begin
      p = make(2, 1, (n % 4 == 3) ? 1 + n % 4 : random_len(12));
      if (n % 4 == 3) p.force_escape = 1;
      later.push_back(p);
      void'(make(3, 1, random_len(12)));
    end
    wait_drained(100);
    foreach (later[i]) begin
      if (later[i].outcome != OUT_DELIVERED)
        model.fail($sformatf("%s ended as %s after the reset", later[i].name(),
                             later[i].outcome.name()));
      if (later[i].seq != i) model.fail($sformatf("%s numbered after the reset", later[i].name()));
    end

    $display("fence: %0d packets retired by the fence, %0d delivered after the reset",
             fenced.size(), later.size());
  endtask
