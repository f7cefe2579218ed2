  // The acknowledged word of flow 9/1 in the head RAM is damaged in copy 0 and found by a head,
  // and a stream of acknowledgements of other flows writes that RAM every cycle, so the
  // write-back waits. Copy 1 is then damaged as well, and the next head of 9/1 must take the
  // value held for the write-back instead of fencing the flow.
  localparam int unsigned PENDING_DEST = 9;
  localparam int unsigned PENDING_CLASS = 1;
  localparam int unsigned PENDING_FLOW = PENDING_DEST * NUM_CLASSES + PENDING_CLASS;

  int unsigned pending_credits [$];
  sent_head_t  pending_sent    [$];
  err_evt_t    pending_events  [$];
  int unsigned pending_uncorrected;
  int unsigned pending_drops;

  always @(posedge clk) begin
    if (test_name == "pending_lost" && rst_n) begin
      if (link.valid) begin
        pending_credits.push_back(int'(link.vc));
        if (link_ctrl.ftype[0]) begin
          pending_sent.push_back('{int'(link_hdr.dest), int'(link_hdr.cls), int'(link_hdr.seq),
                                   link_hdr.mode});
        end
      end
      if (stat.err.valid) pending_events.push_back(stat.err);
      pending_uncorrected += int'(stat.inc[CNT_ECC_UNCORRECTED]);
      pending_drops += int'(stat.inc[CNT_RX_DROPS]);
    end
  end

  always @(negedge clk) begin
    if (test_name == "pending_lost") begin
      link.credit_valid = 1'b0;
      if (rst_n && pending_credits.size() != 0) begin
        link.credit_valid = 1'b1;
        link.credit_vc = VC_W'(pending_credits.pop_front());
      end
    end
  end

  function automatic logic [COUNTS_CODE_W-1:0] pending_flips();
    int unsigned first;
    int unsigned second;
    first = $urandom_range(COUNTS_CODE_W - 1);
    second = $urandom_range(COUNTS_CODE_W - 2);
    if (second >= first) second++;
    return (COUNTS_CODE_W'(1) << first) | (COUNTS_CODE_W'(1) << second);
  endfunction

  task automatic pending_expect_head(int unsigned dest, int unsigned cls, int unsigned seq,
                                     mode_e mode);
    sent_head_t head;
    repeat (8) @(negedge clk);
    if (pending_sent.size() == 0) fail($sformatf("no head of %0d/%0d sent", dest, cls));
    head = pending_sent.pop_front();
    if (head.dest != dest || head.cls != cls || head.seq != seq || head.mode != mode) begin
      fail($sformatf("head %0d/%0d seq %0d mode %s sent, expected %0d/%0d seq %0d mode %s",
                     head.dest, head.cls, head.seq, head.mode.name(), dest, cls, seq,
                     mode.name()));
    end
  endtask

  // one sequenced acknowledgement per cycle, for the open packets of the listed flows
  task automatic pending_ack_stream(int unsigned dests[$], int unsigned classes);
    foreach (dests[index]) begin
      for (int unsigned cls = 0; cls < classes; cls++) begin
        ack.valid = 1'b1;
        ack.msg = '{dest: NODE_W'(NODE_ID), acker: NODE_W'(dests[index]), cls: CLASS_W'(cls),
                    mode: MODE_OPEN, kind: ACK_SEQUENCED};
        @(negedge clk);
      end
    end
    ack.valid = 1'b0;
    ack.msg = '0;
  endtask

  initial begin
    if (test_name == "pending_lost") begin
      int unsigned others[$] = '{2, 3, 4, 6, 7, 8, 10, 11, 12, 13, 14, 15};
      bit pending_at_second_head;
      inject.valid = 1'b0;
      inject.flit = '0;
      ack.valid = 1'b0;
      ack.msg = '0;
      link.credit_valid = 1'b0;
      link.credit_vc = '0;
      pending_uncorrected = 0;
      pending_drops = 0;
      wait (rst_n);
      repeat (3) @(negedge clk);

      // 9/1 sends and has acknowledged packets 0 and 1
      for (int unsigned seq = 0; seq < 2; seq++) begin
        fence_idle();
        fence_frame(PENDING_DEST, PENDING_CLASS, 1);
        pending_expect_head(PENDING_DEST, PENDING_CLASS, seq, MODE_OPEN);
        fence_ack(PENDING_DEST, PENDING_CLASS, MODE_OPEN, ACK_SEQUENCED);
      end

      // one open packet outstanding in each of 48 other flows
      foreach (others[index]) begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          fence_frame(others[index], cls, 1);
          pending_expect_head(others[index], cls, 0, MODE_OPEN);
        end
      end
      repeat (8) @(negedge clk);
      pending_events.delete();
      if (pending_uncorrected != 0) fail("uncorrectable error before the damage");

      // copy 0 damaged, found by a head while the acknowledgements keep the RAM busy
      u_dut.u_acked_head.gen_copy[0].u_ram.memory[PENDING_FLOW] ^= pending_flips();
      fork
        pending_ack_stream(others, NUM_CLASSES);
        begin
          repeat (4) @(negedge clk);
          fence_frame(PENDING_DEST, PENDING_CLASS, 1);
          repeat (10) @(negedge clk);
          if (!u_dut.u_acked_head.scrub_pending ||
              int'(u_dut.u_acked_head.scrub_addr) != PENDING_FLOW)
            fail("write-back of the damaged word not waiting");
          u_dut.u_acked_head.gen_copy[1].u_ram.memory[PENDING_FLOW] ^= pending_flips();
          repeat (2) @(negedge clk);
          fence_frame(PENDING_DEST, PENDING_CLASS, 1);
          pending_at_second_head = u_dut.u_acked_head.scrub_pending &&
              (int'(u_dut.u_acked_head.scrub_addr) == PENDING_FLOW);
        end
      join
      if (!pending_at_second_head) fail("write-back done before the second head was read");
      pending_expect_head(PENDING_DEST, PENDING_CLASS, 2, MODE_OPEN);
      pending_expect_head(PENDING_DEST, PENDING_CLASS, 3, MODE_RESERVED);
      foreach (pending_events[index]) begin
        if (pending_events[index].kind == ERR_FLOW_FENCED)
          fail($sformatf("flow fenced with detail %h", pending_events[index].detail));
      end
      if (pending_drops != 0) fail($sformatf("%0d frames dropped", pending_drops));
      if (pending_uncorrected != 2)
        fail($sformatf("ECC_UNCORRECTED counted %0d reads, expected 2", pending_uncorrected));

      // the write-back repairs both copies once the acknowledgements stop
      repeat (4) @(negedge clk);
      if (u_dut.u_acked_head.scrub_pending) fail("write-back still waiting after the stream");
      fence_ack(PENDING_DEST, PENDING_CLASS, MODE_OPEN, ACK_SEQUENCED);
      fence_ack(PENDING_DEST, PENDING_CLASS, MODE_RESERVED, ACK_BOTH);
      fence_idle();
      fence_frame(PENDING_DEST, PENDING_CLASS, 1);
      pending_expect_head(PENDING_DEST, PENDING_CLASS, 4, MODE_OPEN);
      if (pending_uncorrected != 2) fail("damaged word found again after its write-back");
      if (pending_sent.size() != 0) fail("unexpected head sent");
      $display("pending_lost: no fence, 2 uncorrectable reads counted, word repaired");
      $display("TEST PASSED");
      $finish;
    end
  end
