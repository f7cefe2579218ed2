  // Directed test of the drain status per destination, the fence command of FLOW_FENCE and
  // the flow reset of a drained flow, including a head that reaches the stage with the reset.
  int unsigned drain_reported;

  always @(posedge clk) begin
    if (test_name == "drain" && rst_n) begin
      if (drained[MAX_NODES-1:NODES] != '0) begin
        fail($sformatf("drain status %h set for destinations beyond the mesh", drained));
      end
    end
  end

  task automatic expect_drained(string step, logic [NODES-1:0] want);
    repeat (DRAIN_SETTLE) @(negedge clk);
    if (drained[NODES-1:0] !== want) begin
      fail($sformatf("%s: drain status %h, expected %h", step, drained[NODES-1:0], want));
    end
    drain_reported++;
  endtask

  function automatic logic [NODES-1:0] busy(int unsigned dests[]);
    logic [NODES-1:0] status = '1;
    foreach (dests[index]) status[dests[index]] = 1'b0;
    return status;
  endfunction

  // a frame of the flow that reaches the stage with the reset command, or a cycle before it
  task automatic reset_meets_frame(int unsigned dest, int unsigned cls, int unsigned offset);
    fork
      fence_frame(dest, cls, 1);
      begin
        repeat (offset) @(negedge clk);
        flow_reset_drive = '{valid: 1'b1, src: NODE_W'(NODE_ID), dest: NODE_W'(dest),
                             cls: CLASS_W'(cls), fence: 1'b0};
        @(negedge clk);
        flow_reset_drive = '0;
      end
    join
  endtask

  initial begin
    if (test_name == "drain") begin
      int unsigned drops_before;
      inject.valid = 1'b0;
      inject.flit = '0;
      ack.valid = 1'b0;
      ack.msg = '0;
      link.credit_valid = 1'b0;
      link.credit_vc = '0;
      fence_drops = 0;
      fence_uncorrected = 0;
      drain_reported = 0;
      wait (rst_n);
      repeat (3) @(negedge clk);
      expect_drained("after reset", '1);

      // flow 9/1 loses its sent word while 9/2 runs beside it
      fence_frame(9, 1, 2);
      expect_head(9, 1, 0, MODE_OPEN);
      expect_drained("9/1 sent", busy('{9}));
      fence_ack(9, 1, MODE_OPEN, ACK_SEQUENCED);
      expect_drained("9/1 acknowledged", '1);
      fence_damage("u_sent_head");
      fence_idle();
      fence_frame(9, 1, 1);
      expect_head(9, 1, 1, MODE_OPEN);
      fence_frame(9, 1, 2);
      expect_event(ERR_FLOW_FENCED, 16'h0918);
      fence_frame(9, 2, 3);
      expect_head(9, 2, 0, MODE_OPEN);
      fence_frame(3, 0, 1);
      expect_head(3, 0, 0, MODE_OPEN);
      expect_quiet("fence of 9/1");
      expect_drained("9/1 fenced, 9/2 and 3/0 sent", busy('{9, 3}));

      // the drain of 9 waits for the fenced flow, whose counts are lost
      fence_ack(9, 2, MODE_OPEN, ACK_SEQUENCED);
      expect_drained("9/2 acknowledged", busy('{9, 3}));
      fence_ack(9, 1, MODE_OPEN, ACK_SEQUENCED);
      expect_quiet("absorbed acknowledgement");
      expect_drained("9/1 acknowledged", busy('{3}));

      // 3/0 is stopped by the fence command with a reserved packet outstanding
      fence_frame(3, 0, 2);
      expect_head(3, 0, 1, MODE_RESERVED);
      fence_stop(NODE_ID, 3, 0);
      drops_before = fence_drops;
      fence_frame(3, 0, 2);
      expect_event(ERR_FLOW_FENCED, 16'h0300);
      expect_quiet("frame of the stopped flow");
      if (fence_drops != drops_before + 1) fail("frame of the stopped flow not dropped");
      fence_frame(3, 1, 1);
      expect_head(3, 1, 0, MODE_OPEN);
      fence_ack(3, 0, MODE_OPEN, ACK_SEQUENCED);
      fence_ack(3, 1, MODE_OPEN, ACK_SEQUENCED);
      expect_quiet("acknowledgements to 3");
      expect_drained("reserved packet of 3/0 outstanding", busy('{3}));
      fence_ack(3, 0, MODE_RESERVED, ACK_BOTH);
      expect_quiet("release of the stopped flow");
      expect_drained("3 drained", '1);

      // the reset restarts both flows at number 0, and the released reservation is free
      fence_idle();
      fence_reset(9, 1);
      fence_reset(3, 0);
      fence_frame(9, 1, 1);
      expect_head(9, 1, 0, MODE_OPEN);
      fence_frame(3, 0, 1);
      expect_head(3, 0, 0, MODE_OPEN);
      fence_frame(3, 0, 1);
      expect_head(3, 0, 1, MODE_RESERVED);
      expect_drained("restarted flows", busy('{9, 3}));
      fence_ack(9, 1, MODE_OPEN, ACK_SEQUENCED);
      fence_ack(3, 0, MODE_OPEN, ACK_SEQUENCED);
      fence_ack(3, 0, MODE_RESERVED, ACK_BOTH);
      expect_quiet("restarted flows acknowledged");
      expect_drained("restarted flows acknowledged", '1);

      // fence commands for another source or a destination beyond the mesh change nothing
      fence_stop(NODE_ID + 1, 4, 0);
      fence_stop(NODE_ID, NODES + 4, 0);
      fence_frame(4, 0, 1);
      expect_head(4, 0, 0, MODE_OPEN);
      fence_ack(4, 0, MODE_OPEN, ACK_SEQUENCED);
      expect_quiet("commands for other flows");

      // heads of 12/2 that reach the stage with the reset, and a cycle before it
      fence_frame(12, 2, 1);
      expect_head(12, 2, 0, MODE_OPEN);
      fence_ack(12, 2, MODE_OPEN, ACK_SEQUENCED);
      fence_idle();
      fence_frame(12, 2, 1);
      expect_head(12, 2, 1, MODE_OPEN);
      fence_ack(12, 2, MODE_OPEN, ACK_SEQUENCED);
      fence_idle();
      fence_stop(NODE_ID, 12, 2);
      reset_meets_frame(12, 2, 0);
      expect_head(12, 2, 0, MODE_OPEN);
      expect_quiet("head loaded with the reset");
      fence_ack(12, 2, MODE_OPEN, ACK_SEQUENCED);
      fence_stop(NODE_ID, 12, 2);
      drops_before = fence_drops;
      reset_meets_frame(12, 2, 1);
      expect_event(ERR_FLOW_FENCED, 16'h0C20);
      expect_quiet("head decided with the reset");
      if (fence_drops != drops_before + 1) fail("head decided with the reset not dropped");
      fence_idle();
      fence_frame(12, 2, 1);
      expect_head(12, 2, 0, MODE_OPEN);
      fence_ack(12, 2, MODE_OPEN, ACK_SEQUENCED);
      expect_quiet("end");
      expect_drained("end", '1);

      if (fence_drops != 3) fail($sformatf("RX_DROPS counted %0d frames, expected 3", fence_drops));
      $display("drain test: %0d drain checks, %0d frames dropped, %0d lost reads counted",
               drain_reported, fence_drops, fence_uncorrected);
      $display("TEST PASSED");
      $finish;
    end
  end
