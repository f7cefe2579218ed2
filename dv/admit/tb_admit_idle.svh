  // Directed test of the idle periods of rule 1. Each pair of heads of one flow is decided in
  // chosen cycles around the period boundaries, the first acknowledged before the second.

  int unsigned idle_link_now [$];

  always @(posedge clk) begin
    if ((test_name == "idle_period" || test_name == "escape_stall") && rst_n && link.valid
        && link_ctrl.ftype[0]) begin
      idle_link_now.push_back(int'(now));
    end
  end

  // the head is presented in the cycle before its decision, with nothing ahead of it
  task automatic idle_frame_at(int unsigned dest, int unsigned cls, int unsigned decide_now);
    if (int'(now) >= int'(decide_now) - 1) fail($sformatf("cycle %0d already passed", decide_now));
    while (now != TIME_W'(decide_now - 1)) @(negedge clk);
    fence_frame(dest, cls, 1);
  endtask

  task automatic idle_expect(int unsigned dest, int unsigned cls, int unsigned seq, mode_e mode,
                             int unsigned decide_now);
    int unsigned link_now;
    expect_head(dest, cls, seq, mode);
    link_now = idle_link_now.pop_front();
    if (link_now != (decide_now + 1) % (1 << TIME_W)) begin
      fail($sformatf("head %0d/%0d seq %0d decided at %0d, meant for %0d", dest, cls, seq,
                     link_now - 1, decide_now));
    end
  endtask

  // first head at offset first_at of the period that starts at base, second at offset
  // second_at of the period that many periods later, with the first acknowledged in between
  task automatic idle_pair(int unsigned dest, int unsigned cls, int unsigned base,
                           int unsigned first_at, mode_e first_mode, int unsigned periods,
                           int unsigned second_at, mode_e second_mode, ref int unsigned seq);
    int unsigned first_now;
    int unsigned second_now;
    first_now = base + first_at;
    second_now = base + periods * IDLE_PERIOD + second_at;
    idle_frame_at(dest, cls, first_now);
    idle_expect(dest, cls, seq, first_mode, first_now);
    fence_ack(dest, cls, first_mode, ACK_SEQUENCED);
    seq++;
    idle_frame_at(dest, cls, second_now);
    idle_expect(dest, cls, seq, second_mode, second_now);
    fence_ack(dest, cls, second_mode, ACK_SEQUENCED);
    seq++;
    $display("idle_period: heads of %0d/%0d decided at %0d and %0d, the second %s", dest, cls,
             first_now, second_now, second_mode.name());
  endtask

  initial begin
    if (test_name == "idle_period") begin
      int unsigned seq;
      int unsigned base;
      inject.valid = 1'b0;
      inject.flit = '0;
      ack.valid = 1'b0;
      ack.msg = '0;
      link.credit_valid = 1'b0;
      link.credit_vc = '0;
      wait (rst_n);
      repeat (3) @(negedge clk);

      // The periods run from a cycle in which now[6:0] is 0, and a new flow starts idle.
      seq = 0;
      base = IDLE_PERIOD;
      idle_pair(9, 1, base, IDLE_PERIOD - 1, MODE_OPEN, 1, IDLE_PERIOD - 1, MODE_ORDERED, seq);
      seq = 0;
      base = 4 * IDLE_PERIOD;
      idle_pair(10, 1, base, IDLE_PERIOD - 1, MODE_OPEN, 1, IDLE_PERIOD, MODE_OPEN, seq);
      seq = 0;
      base = 7 * IDLE_PERIOD;
      idle_pair(11, 1, base, 0, MODE_OPEN, 1, IDLE_PERIOD - 1, MODE_ORDERED, seq);
      seq = 0;
      base = 10 * IDLE_PERIOD;
      idle_pair(12, 1, base, 0, MODE_OPEN, 2, 0, MODE_OPEN, seq);

      // a flow that sends within the periods stays ordered, one that stops goes open, and two
      // boundaries make it idle even when less than two periods have passed
      seq = 0;
      base = 13 * IDLE_PERIOD;
      idle_pair(3, 2, base, 20, MODE_OPEN, 0, 60, MODE_ORDERED, seq);
      base = 16 * IDLE_PERIOD;
      idle_pair(3, 2, base, 40, MODE_OPEN, 1, 100, MODE_ORDERED, seq);
      base = 20 * IDLE_PERIOD;
      idle_pair(3, 2, base, 90, MODE_OPEN, 2, 1, MODE_OPEN, seq);

      // a flow reset leaves the head sent before it counting
      base = 24 * IDLE_PERIOD;
      idle_frame_at(4, 0, base + 10);
      idle_expect(4, 0, 0, MODE_OPEN, base + 10);
      fence_ack(4, 0, MODE_OPEN, ACK_SEQUENCED);
      fence_reset(4, 0);
      idle_frame_at(4, 0, base + 60);
      idle_expect(4, 0, 0, MODE_ORDERED, base + 60);
      fence_ack(4, 0, MODE_ORDERED, ACK_SEQUENCED);
      expect_quiet("idle periods");

      // reset clears the periods, so the flow is idle right after it
      base = 27 * IDLE_PERIOD;
      idle_frame_at(4, 0, base + 10);
      idle_expect(4, 0, 1, MODE_OPEN, base + 10);
      fence_ack(4, 0, MODE_OPEN, ACK_SEQUENCED);
      idle_frame_at(4, 0, base + 40);
      idle_expect(4, 0, 2, MODE_ORDERED, base + 40);
      fence_ack(4, 0, MODE_ORDERED, ACK_SEQUENCED);
      repeat (8) @(negedge clk);
      if (fence_credits.size() != 0) fail("credits still due before the reset");
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      fence_sent.delete();
      idle_link_now.delete();
      idle_frame_at(4, 0, 2);
      idle_expect(4, 0, 0, MODE_OPEN, 2);
      fence_ack(4, 0, MODE_OPEN, ACK_SEQUENCED);
      expect_quiet("after reset");
      $display("TEST PASSED");
      $finish;
    end
  end
