  // A flow fenced by a lost acknowledged word still has outstanding counts in the head RAM,
  // because the acknowledgements absorbed after the fence write nothing. Its reset is driven
  // with a fresh head of the flow presented from three cycles before to three cycles after,
  // the same cycle last, because the admission checker stops the run if that head is sent.
  int unsigned edge_credits [$];
  sent_head_t  edge_sent    [$];
  err_evt_t    edge_events  [$];
  int unsigned edge_drops;

  // link and counter monitor, credits returned one per cycle
  always @(posedge clk) begin
    if (test_name == "reset_edge" && rst_n) begin
      if (link.valid) begin
        edge_credits.push_back(int'(link.vc));
        if (link_ctrl.ftype[0]) begin
          edge_sent.push_back('{int'(link_hdr.dest), int'(link_hdr.cls), int'(link_hdr.seq),
                                link_hdr.mode});
        end
      end
      if (stat.err.valid) edge_events.push_back(stat.err);
      edge_drops += int'(stat.inc[CNT_RX_DROPS]);
    end
  end

  // printed at the falling edge, ahead of the checker that stops the run at the next edge
  always @(negedge clk) begin
    if (test_name == "reset_edge") begin
      if (rst_n && link.valid && link_ctrl.ftype[0]) begin
        $display("[%0t] head %0d/%0d seq %0d %s sent", $time, link_hdr.dest, link_hdr.cls,
                 link_hdr.seq, link_hdr.mode.name());
      end
      link.credit_valid = 1'b0;
      if (rst_n && edge_credits.size() != 0) begin
        link.credit_valid = 1'b1;
        link.credit_vc = VC_W'(edge_credits.pop_front());
      end
    end
  end

  function automatic int unsigned edge_count(err_kind_e kind, logic [DETAIL_W-1:0] detail);
    int unsigned count = 0;
    foreach (edge_events[i]) begin
      if (edge_events[i].kind == kind && edge_events[i].detail == detail) count++;
    end
    return count;
  endfunction

  task automatic edge_expect_head(int unsigned dest, int unsigned cls, int unsigned seq);
    sent_head_t head;
    repeat (8) @(negedge clk);
    if (edge_sent.size() != 1) fail($sformatf("%0d heads sent, expected seq %0d of %0d/%0d",
                                              edge_sent.size(), seq, dest, cls));
    head = edge_sent.pop_front();
    if (head.dest != dest || head.cls != cls || head.seq != seq || head.mode != MODE_OPEN) begin
      fail($sformatf("head %0d/%0d seq %0d mode %s sent, expected %0d/%0d seq %0d open",
                     head.dest, head.cls, head.seq, head.mode.name(), dest, cls, seq));
    end
  endtask

  task automatic edge_reset_beside_head(int unsigned dest, int unsigned cls, int offset);
    fork
      begin
        if (offset < 0) repeat (-offset) @(negedge clk);
        $display("[%0t] reset of %0d/%0d driven", $time, dest, cls);
        flow_reset_drive = '{valid: 1'b1, src: NODE_W'(NODE_ID), dest: NODE_W'(dest),
                             cls: CLASS_W'(cls), fence: 1'b0};
        @(negedge clk);
        flow_reset_drive = '0;
      end
      begin
        if (offset > 0) repeat (offset) @(negedge clk);
        fence_frame(dest, cls, 1);
      end
    join
    repeat (12) @(negedge clk);
  endtask

  initial begin
    if (test_name == "reset_edge") begin
      int unsigned faults;
      int unsigned dest_list[7] = '{12, 9, 3, 2, 11, 7, 14};
      int offset_list[7] = '{-3, -2, -1, 1, 2, 3, 0};
      inject.valid = 1'b0;
      inject.flit = '0;
      ack.valid = 1'b0;
      ack.msg = '0;
      link.credit_valid = 1'b0;
      link.credit_vc = '0;
      edge_drops = 0;
      faults = 0;
      wait (rst_n);
      repeat (3) @(negedge clk);

      foreach (offset_list[round]) begin
        int offset;
        int unsigned dest;
        int unsigned drops_before;
        int unsigned cls;
        logic [DETAIL_W-1:0] start_detail;
        logic [DETAIL_W-1:0] drop_detail;
        offset = offset_list[round];
        dest = dest_list[round];
        cls = 2;
        start_detail = {8'(dest), 4'(cls), 1'b1, 3'd1};
        drop_detail = {8'(dest), 4'(cls), 4'd0};

        // open packets 0 and 1 sent, the first acknowledgement writes the acknowledged word
        // damaged in both copies and the second finds it lost
        fence_frame(dest, cls, 1);
        edge_expect_head(dest, cls, 0);
        fence_damage("u_acked_ack");
        fence_ack(dest, cls, MODE_OPEN, ACK_SEQUENCED);
        fence_idle();
        fence_frame(dest, cls, 1);
        edge_expect_head(dest, cls, 1);
        edge_events.delete();
        fence_ack(dest, cls, MODE_OPEN, ACK_SEQUENCED);
        repeat (8) @(negedge clk);
        if (edge_count(ERR_FLOW_FENCED, start_detail) != 1)
          fail($sformatf("flow %0d/%0d not fenced by its lost word", dest, cls));
        edge_events.delete();

        // reset beside a fresh head
        drops_before = edge_drops;
        fence_idle();
        edge_reset_beside_head(dest, cls, offset);
        if (edge_sent.size() != 0) begin
          sent_head_t head;
          head = edge_sent.pop_front();
          if (head.seq != 0 || head.mode != MODE_OPEN) begin
            $display("offset %0d: head of %0d/%0d sent with seq %0d mode %s after the reset",
                     offset, dest, cls, head.seq, head.mode.name());
            faults++;
            continue;
          end
          $display("offset %0d: head sent as seq 0 open", offset);
          fence_ack(dest, cls, MODE_OPEN, ACK_SEQUENCED);
          fence_idle();
          fence_frame(dest, cls, 1);
          edge_expect_head(dest, cls, 1);
        end else begin
          if (edge_drops != drops_before + 1 || edge_count(ERR_FLOW_FENCED, drop_detail) != 1)
            fail($sformatf("offset %0d: head neither sent nor dropped and reported", offset));
          $display("offset %0d: head dropped as fenced", offset);
          fence_idle();
          fence_frame(dest, cls, 1);
          edge_expect_head(dest, cls, 0);
        end
        edge_events.delete();
      end

      if (faults != 0) begin
        fail($sformatf("%0d of 7 offsets sent a head of the reset flow with an old number",
                       faults));
      end
      $display("TEST PASSED");
      $finish;
    end
  end
