  // A damaged acknowledged word of flow 12/c is found in the cycle before, the same cycle as
  // or the cycle after a fresh head of the flow, and then a damaged sent word of 9/3 and a
  // damaged acknowledged word of 12/3 are found in one cycle.
  function automatic int unsigned count_events(logic [DETAIL_W-1:0] detail);
    int unsigned count = 0;
    foreach (fence_events[i]) begin
      if (fence_events[i].kind == ERR_FLOW_FENCED && fence_events[i].detail == detail) count++;
    end
    return count;
  endfunction

  // the start reports of one burst, one per cycle in the order given and nothing else
  task automatic expect_starts(string step, logic [DETAIL_W-1:0] details[]);
    if (fence_events.size() != details.size()) begin
      fail($sformatf("%s: %0d events, expected %0d start reports", step, fence_events.size(),
                     details.size()));
    end
    foreach (details[index]) begin
      if (fence_events[index].kind != ERR_FLOW_FENCED || fence_events[index].detail != details[index])
      begin
        fail($sformatf("%s: event %0d is %s with detail %h, expected FLOW_FENCED with %h", step,
                       index, fence_events[index].kind.name(), fence_events[index].detail,
                       details[index]));
      end
      if (fence_event_times[index] != fence_event_times[0] + index) begin
        fail($sformatf("%s: start %0d reported %0d cycles after the first", step, index,
                       fence_event_times[index] - fence_event_times[0]));
      end
    end
    fence_events.delete();
    fence_event_times.delete();
  endtask

  task automatic meet_ack(int unsigned dest, int unsigned cls, int offset);
    fork
      begin
        if (offset > 0) repeat (offset) @(negedge clk);
        fence_frame(dest, cls, 1);
      end
      begin
        if (offset < 0) repeat (-offset) @(negedge clk);
        fence_ack(dest, cls, MODE_OPEN, ACK_SEQUENCED);
      end
    join
    repeat (10) @(negedge clk);
  endtask

  initial begin
    if (test_name == "fence_pair") begin
      int unsigned drops_before;
      int unsigned quad_dests[4] = '{2, 10, 6, 14};
      inject.valid = 1'b0;
      inject.flit = '0;
      ack.valid = 1'b0;
      ack.msg = '0;
      link.credit_valid = 1'b0;
      link.credit_vc = '0;
      fence_drops = 0;
      fence_uncorrected = 0;
      wait (rst_n);
      repeat (3) @(negedge clk);

      // the head meets the lost acknowledgement read at offsets -1, 0 and +1
      for (int offset = -1; offset <= 1; offset++) begin
        int unsigned cls;
        logic [DETAIL_W-1:0] start_detail;
        logic [DETAIL_W-1:0] drop_detail;
        cls = offset + 1;
        start_detail = {8'd12, 4'(cls), 1'b1, 3'd1};
        drop_detail = {8'd12, 4'(cls), 4'd0};
        fence_frame(12, cls, 1);
        expect_head(12, cls, 0, MODE_OPEN);
        fence_damage("u_acked_ack");
        fence_ack(12, cls, MODE_OPEN, ACK_SEQUENCED);
        fence_idle();
        fence_frame(12, cls, 1);
        expect_head(12, cls, 1, MODE_OPEN);
        expect_quiet("set-up");

        drops_before = fence_drops;
        meet_ack(12, cls, offset);
        if (count_events(start_detail) != 1)
          fail($sformatf("offset %0d: %0d start reports for 12/%0d", offset,
                         count_events(start_detail), cls));
        if (fence_sent.size() != 0) begin
          // a head sent beside the lost read keeps the next number and a legal mode
          if (fence_sent[0].seq != 2 || fence_sent[0].mode != MODE_RESERVED)
            fail($sformatf("offset %0d: head sent with seq %0d mode %s", offset,
                           fence_sent[0].seq, fence_sent[0].mode.name()));
          if (fence_drops != drops_before) fail("head both sent and dropped");
          $display("offset %0d: head sent as seq 2 reserved", offset);
          void'(fence_sent.pop_front());
          fence_ack(12, cls, MODE_RESERVED, ACK_BOTH);
        end else begin
          if (fence_drops != drops_before + 1 || count_events(drop_detail) != 1)
            fail($sformatf("offset %0d: head neither sent nor dropped and reported", offset));
          $display("offset %0d: head dropped", offset);
        end
        fence_events.delete();
        fence_event_times.delete();

        // the flow stays fenced and the reservation at 12 is free again
        fence_frame(12, cls, 1);
        expect_event(ERR_FLOW_FENCED, drop_detail);
        expect_quiet("later frame");
        fence_idle();
        fence_frame(12, 3, 1);
        expect_head(12, 3, offset + 1, MODE_OPEN);
        fence_ack(12, 3, MODE_OPEN, ACK_SEQUENCED);
        expect_quiet("other class");
      end

      // two flows lose a word in one cycle
      fence_frame(9, 3, 1);
      expect_head(9, 3, 0, MODE_OPEN);
      fence_ack(9, 3, MODE_OPEN, ACK_SEQUENCED);
      fence_idle();
      fence_frame(12, 3, 1);
      expect_head(12, 3, 3, MODE_OPEN);
      fence_damage("u_acked_ack");
      fence_ack(12, 3, MODE_OPEN, ACK_SEQUENCED);
      fence_idle();
      fence_frame(12, 3, 1);
      expect_head(12, 3, 4, MODE_OPEN);
      fence_damage("u_sent_head");
      fence_idle();
      fence_frame(9, 3, 1);
      expect_head(9, 3, 1, MODE_OPEN);
      fence_ack(9, 3, MODE_OPEN, ACK_SEQUENCED);
      expect_quiet("set-up of the pair");
      drops_before = fence_drops;
      fork
        fence_frame(9, 3, 1);
        fence_ack(12, 3, MODE_OPEN, ACK_SEQUENCED);
      join
      repeat (10) @(negedge clk);
      if (fence_drops != drops_before + 1) fail("frame of 9/3 not dropped");

      // the head's start is reported first and the acknowledgement's start in the next cycle
      expect_starts("pair", '{{8'd9, 4'd3, 4'b1000}, {8'd12, 4'd3, 4'b1001}});
      fence_frame(12, 3, 1);
      expect_event(ERR_FLOW_FENCED, {8'd12, 4'd3, 4'd0});
      expect_quiet("12/3 after the pair");

      // Two more starts meet the waiting one: heads of 2/0 and 10/0 in consecutive cycles, each
      // beside an acknowledgement of 6/0 and then 14/0, all four words lost.
      foreach (quad_dests[index]) begin
        fence_frame(quad_dests[index], 0, 1);
        expect_head(quad_dests[index], 0, 0, MODE_OPEN);
        if (index < 2) begin
          fence_ack(quad_dests[index], 0, MODE_OPEN, ACK_SEQUENCED);
          fence_damage("u_sent_head");
        end else begin
          fence_damage("u_acked_ack");
          fence_ack(quad_dests[index], 0, MODE_OPEN, ACK_SEQUENCED);
        end
        fence_idle();
        fence_frame(quad_dests[index], 0, 1);
        expect_head(quad_dests[index], 0, 1, MODE_OPEN);
      end
      expect_quiet("set-up of the quad");
      drops_before = fence_drops;
      fork
        begin
          fence_frame(2, 0, 1);
          fence_frame(10, 0, 1);
        end
        begin
          ack.valid = 1'b1;
          ack.msg = '{dest: NODE_W'(NODE_ID), acker: NODE_W'(6), cls: '0, mode: MODE_OPEN,
                      kind: ACK_SEQUENCED};
          @(negedge clk);
          ack.msg.acker = NODE_W'(14);
          @(negedge clk);
          ack.valid = 1'b0;
          ack.msg = '0;
        end
      join
      repeat (10) @(negedge clk);
      if (fence_drops != drops_before + 2) fail("frames of 2/0 and 10/0 not both dropped");

      // 6/0 waits a cycle and 10/0 another, while the start of 14/0 is lost as specified
      expect_starts("quad", '{{8'd2, 4'd0, 4'b1000}, {8'd6, 4'd0, 4'b1001},
                             {8'd10, 4'd0, 4'b1000}});
      fence_frame(14, 0, 1);
      expect_event(ERR_FLOW_FENCED, {8'd14, 4'd0, 4'd0});
      expect_quiet("14/0 after the quad");

      $display("fence_pair: start reports in consecutive cycles for the pair and three of four");
      $display("fence_pair: %0d frames dropped, %0d lost reads counted", fence_drops,
               fence_uncorrected);
      $display("TEST PASSED");
      $finish;
    end
  end
