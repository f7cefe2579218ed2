  // Random frames from one process, answered as the mesh and the egress would answer them:
  // credits come back at random and every head is acknowledged in the order of its flow. The
  // flow reset and fair share tests below steer it and make their own checks.
  localparam int unsigned STALL_BOUND = 4000;
  localparam int unsigned TRAFFIC_FLOWS = NODES * NUM_CLASSES;

  bit           traffic_on;
  int unsigned  traffic_tick;
  int unsigned  traffic_load;
  int unsigned  traffic_max_len;
  int unsigned  traffic_ack_min;
  int unsigned  traffic_ack_max;
  int unsigned  traffic_credit_percent;
  int           traffic_focus_dest;
  int unsigned  traffic_focus_cls;
  int           traffic_avoid_dest;

  // frame on the ingress side
  bit           frame_busy;
  int unsigned  frame_dest;
  int unsigned  frame_cls;
  int unsigned  frame_len;
  int unsigned  frame_index;
  int unsigned  frame_gap;
  int unsigned  frames_made;
  int unsigned  stall_cycles;

  // heads on the link and what they must carry
  int unsigned  heads_seen;
  int unsigned  traffic_expect_seq [TRAFFIC_FLOWS];
  bit           traffic_reset_due  [TRAFFIC_FLOWS];
  int unsigned  traffic_reset_tick [TRAFFIC_FLOWS];
  int unsigned  traffic_last_due   [TRAFFIC_FLOWS];
  int unsigned  traffic_credits    [$];
  pending_ack_t traffic_acks       [$];
  int unsigned  heads_after_reset  [TRAFFIC_FLOWS];
  mode_e        first_mode_after_reset [TRAFFIC_FLOWS];
  int unsigned  traffic_drops;

  // unexpected acknowledgements may be reported for this flow only, and are counted
  int           protocol_flow;
  int unsigned  protocol_reports;

  // flow resets that found a head of their flow waiting at admission
  int unsigned  resets_meeting_wait;

  // the latest stamp after its presentation, in epochs, and the heads sent since a mark
  int unsigned  stamp_late_max;
  int unsigned  heads_since_mark;

  // presentation cycle of each frame, as the ingress gives it to every beat, for the heads
  // accepted and not yet on the link
  logic [TIME_W-1:0] frame_presented;
  logic [TIME_W-1:0] head_presented [$];

  function automatic int unsigned traffic_flow(int unsigned dest, int unsigned cls);
    return dest * NUM_CLASSES + cls;
  endfunction

  task automatic traffic_clear();
    frame_busy = 1'b0;
    frame_gap = 0;
    stall_cycles = 0;
    traffic_credits.delete();
    traffic_acks.delete();
    head_presented.delete();
    foreach (traffic_expect_seq[flow]) begin
      traffic_expect_seq[flow] = 0;
      traffic_reset_due[flow] = 1'b0;
      traffic_last_due[flow] = 0;
    end
  endtask

  // a reset of one flow, driven for one cycle from this edge
  task automatic traffic_flow_reset(int unsigned dest, int unsigned cls, bit fence);
    flow_reset_drive <= '{valid: !fence, src: NODE_W'(NODE_ID), dest: NODE_W'(dest),
                          cls: CLASS_W'(cls), fence: fence};
    if (!fence) begin
      traffic_reset_due[traffic_flow(dest, cls)] = 1'b1;
      traffic_reset_tick[traffic_flow(dest, cls)] = traffic_tick;
      heads_after_reset[traffic_flow(dest, cls)] = 0;
    end
    @(posedge clk);
    if (!fence && u_dut.stage_valid && !u_dut.in_packet && u_dut.in_head && u_dut.head_wait
        && int'(u_dut.head_flow) == traffic_flow(dest, cls)) begin
      resets_meeting_wait++;
    end
    flow_reset_drive <= '0;
  endtask

  function automatic void traffic_pick();
    int unsigned pick;
    pick = $urandom_range(99);
    if (traffic_focus_dest >= 0 && traffic_avoid_dest < 0 && pick < 80) begin
      frame_dest = traffic_focus_dest;
      frame_cls  = ($urandom_range(3) == 0) ? traffic_focus_cls + 1 : traffic_focus_cls;
    end else begin
      do frame_dest = $urandom_range(NODES - 1); while (int'(frame_dest) == traffic_avoid_dest);
      frame_cls = $urandom_range(NUM_CLASSES - 1);
    end
    frame_len = $urandom_range(traffic_max_len, 1);
    frame_index = 0;
    frame_busy = 1'b1;
  endfunction

  function automatic inject_flit_t traffic_flit();
    inject_flit_t flit;
    flit = '0;
    flit.ctrl.ftype = flit_type_e'({frame_index == frame_len - 1, frame_index == 0});
    if (frame_index == 0) begin
      flit.hdr.dest = NODE_W'(frame_dest);
      flit.hdr.src  = NODE_W'(NODE_ID);
      flit.hdr.cls  = CLASS_W'(frame_cls);
      flit.hdr.len  = LEN_W'(frame_len);
    end
    flit.birth   = frame_presented;
    flit.payload = random_payload();
    return flit;
  endfunction

  task automatic traffic_schedule(int unsigned dest, int unsigned cls, mode_e mode);
    pending_ack_t entry;
    int unsigned  flow;
    int unsigned  due;
    flow = traffic_flow(dest, cls);
    due  = traffic_tick + $urandom_range(traffic_ack_max, traffic_ack_min);
    if (due <= traffic_last_due[flow]) due = traffic_last_due[flow] + 1;
    traffic_last_due[flow] = due;
    entry = '{due: due, acker: dest, cls: cls, mode: mode, kind: ACK_SEQUENCED};
    if (mode == MODE_RESERVED && $urandom_range(1) == 0) entry.kind = ACK_BOTH;
    traffic_acks.push_back(entry);
    if (mode == MODE_RESERVED && entry.kind == ACK_SEQUENCED) begin
      entry.kind = ACK_RELEASE;
      entry.due  = due + $urandom_range(traffic_ack_max, 1);
      traffic_acks.push_back(entry);
    end
  endtask

  function automatic bit traffic_idle();
    return !frame_busy && !inject.valid && traffic_acks.size() == 0
        && traffic_credits.size() == 0 && !link.valid && !ack.valid;
  endfunction

  always @(posedge clk) begin
    if (!traffic_test) begin
      // other tests drive the unit
    end else if (!rst_n) begin
      traffic_clear();
      inject.valid <= 1'b0;
      inject.flit <= '0;
      link.credit_valid <= 1'b0;
      link.credit_vc <= '0;
      ack.valid <= 1'b0;
      ack.msg <= '0;
      if (inject.ready) fail("inject ready during reset");
    end else begin
      traffic_tick++;

      // heads on the link against the numbering of their flow
      if (link.valid) begin
        traffic_credits.push_back(int'(link.vc));
        if (link_ctrl.ftype[0]) begin
          int unsigned flow;
          int unsigned late;
          flow = traffic_flow(int'(link_hdr.dest), int'(link_hdr.cls));
          if (traffic_reset_due[flow] && traffic_tick >= traffic_reset_tick[flow] + 3) begin
            traffic_expect_seq[flow] = 0;
            traffic_reset_due[flow] = 1'b0;
          end
          if (int'(link_hdr.seq) != traffic_expect_seq[flow]) begin
            fail($sformatf("head of %0d/%0d with number %0d, expected %0d", link_hdr.dest,
                           link_hdr.cls, link_hdr.seq, traffic_expect_seq[flow]));
          end
          traffic_expect_seq[flow] = (traffic_expect_seq[flow] + 1) % (1 << SEQ_W);
          if (!traffic_reset_due[flow]) begin
            if (heads_after_reset[flow] == 0) first_mode_after_reset[flow] = link_hdr.mode;
            heads_after_reset[flow]++;
          end
          if (head_presented.size() == 0) fail("head on the link that was never accepted");
          late = int'(EPOCH_W'(link.flit.birth - time_epoch(head_presented.pop_front())));
          if (late > stamp_late_max) stamp_late_max = late;
          heads_seen++;
          heads_since_mark++;
          traffic_schedule(int'(link_hdr.dest), int'(link_hdr.cls), link_hdr.mode);
        end
      end

      // events of the unit
      traffic_drops += int'(stat.inc[CNT_RX_DROPS]);
      if (stat.err.valid && stat.err.kind == ERR_PROTOCOL) begin
        int unsigned flow;
        flow = traffic_flow(int'(stat.err.detail[15:8]), int'(stat.err.detail[7:4]));
        if (protocol_flow < 0 || flow != protocol_flow) begin
          fail($sformatf("PROTOCOL with detail %04h", stat.err.detail));
        end
        protocol_reports++;
      end else if (stat.err.valid) begin
        fail($sformatf("error event %s detail %04h", stat.err.kind.name(), stat.err.detail));
      end

      // credits back from the router
      link.credit_valid <= 1'b0;
      if (traffic_credits.size() != 0 && $urandom_range(99) < traffic_credit_percent) begin
        link.credit_valid <= 1'b1;
        link.credit_vc <= VC_W'(traffic_credits.pop_front());
      end

      // acknowledgements, one per cycle, earliest due first
      ack.valid <= 1'b0;
      begin
        int chosen;
        chosen = -1;
        foreach (traffic_acks[index]) begin
          if (traffic_acks[index].due <= traffic_tick
              && (chosen < 0 || traffic_acks[index].due < traffic_acks[chosen].due)) begin
            chosen = index;
          end
        end
        if (chosen >= 0) begin
          ack.valid <= 1'b1;
          ack.msg <= '{dest: NODE_W'(NODE_ID), acker: NODE_W'(traffic_acks[chosen].acker),
                       cls: CLASS_W'(traffic_acks[chosen].cls), mode: traffic_acks[chosen].mode,
                       kind: traffic_acks[chosen].kind};
          traffic_acks.delete(chosen);
        end
      end

      // ingress side, with the port held no longer than an acknowledgement round trip allows
      if (inject.valid && !inject.ready) begin
        stall_cycles++;
        if (stall_cycles > STALL_BOUND) begin
          fail($sformatf("TREADY low for %0d cycles with a frame to %0d/%0d presented",
                         stall_cycles, frame_dest, frame_cls));
        end
      end else begin
        stall_cycles = 0;
      end
      if (inject.valid && inject.ready) begin
        if (frame_index == 0) head_presented.push_back(frame_presented);
        frame_index++;
        if (frame_index == frame_len) begin
          frame_busy = 1'b0;
          frame_gap  = (traffic_load >= 100) ? 0 :
              $urandom_range(2 * frame_len * (100 - traffic_load) / traffic_load);
        end
      end
      if (!frame_busy && traffic_on) begin
        if (frame_gap != 0) begin
          frame_gap--;
        end else begin
          traffic_pick();
          frames_made++;
          frame_presented = now;
        end
      end
      if (inject.valid && !inject.ready) begin
        inject.valid <= 1'b1;
      end else if (frame_busy) begin
        inject.valid <= 1'b1;
        inject.flit  <= traffic_flit();
      end else begin
        inject.valid <= 1'b0;
      end
    end
  end

  task automatic traffic_setup(int unsigned load, int unsigned max_len, int unsigned ack_min,
                               int unsigned ack_max, int unsigned credit_percent);
    traffic_test = 1'b1;
    traffic_on = 1'b0;
    traffic_tick = 0;
    traffic_load = load;
    traffic_max_len = max_len;
    traffic_ack_min = ack_min;
    traffic_ack_max = ack_max;
    traffic_credit_percent = credit_percent;
    traffic_focus_dest = -1;
    traffic_focus_cls = 0;
    traffic_avoid_dest = -1;
    frames_made = 0;
    heads_seen = 0;
    traffic_drops = 0;
    protocol_flow = -1;
    protocol_reports = 0;
    resets_meeting_wait = 0;
    stamp_late_max = 0;
    heads_since_mark = 0;
    foreach (heads_after_reset[flow]) heads_after_reset[flow] = 0;
    traffic_clear();
  endtask

  // every frame made has been sent and answered, and every destination reads drained
  task automatic traffic_finish();
    int unsigned waited_cycles;
    traffic_on = 1'b0;
    waited_cycles = 0;
    while (!traffic_idle()) begin
      @(posedge clk);
      if (++waited_cycles > 20000) fail("traffic did not drain");
    end
    repeat (DRAIN_SETTLE + 2) @(posedge clk);
    if (drained[NODES-1:0] != '1) begin
      fail($sformatf("DRAINED reads %04h with every packet acknowledged", drained[NODES-1:0]));
    end
    if (heads_seen != frames_made || traffic_drops != 0) begin
      fail($sformatf("%0d frames made, %0d heads sent, %0d dropped", frames_made, heads_seen,
                     traffic_drops));
    end
  endtask

  // The head accepted at this edge was loaded under the old value, and a write driven now is
  // in force from the next cycle, when the head is decided.
  task automatic fair_write_beside_head(logic [31:0] value);
    do @(posedge clk); while (!(inject.valid && inject.ready && inject.flit.ctrl.ftype[0]));
    fair_drive <= value;
  endtask

  function automatic int unsigned fair_window_of(logic [31:0] value);
    int unsigned window;
    window = int'(value[FAIR_WINDOW+:FAIR_WINDOW_W]);
    return (window > FAIR_WINDOW_MAX) ? FAIR_WINDOW_MAX : window;
  endfunction

  // A flow reset without the fence while frames of the flow wait at admission, then the
  // fenced procedure on the same flow.
  initial begin
    if (test_name == "reset_unfenced") begin
      int unsigned dest;
      int unsigned cls;
      int unsigned waited_cycles;
      dest = 14;
      cls  = 2;
      traffic_setup(70, 40, 30, 250, 70);
      traffic_focus_dest = dest;
      traffic_focus_cls = cls;
      protocol_flow = traffic_flow(dest, cls);
      wait (rst_n);
      @(posedge clk);
      traffic_on = 1'b1;

      repeat ($urandom_range(900, 600)) @(posedge clk);
      for (int round = 0; round < 4; round++) begin
        if (round != 0) repeat ($urandom_range(250, 150)) @(posedge clk);

        // The flow goes idle and then sends open, reserved and a third frame that waits, which
        // a busy flow never does, because it stays ordered.
        if (round % 2 == 0) begin
          traffic_avoid_dest = dest;
          repeat (2 * IDLE_PERIOD + traffic_ack_max + 50) @(posedge clk);
          traffic_avoid_dest = -1;
          waited_cycles = 0;
          while (!(u_dut.stage_valid && !u_dut.in_packet && u_dut.in_head && u_dut.head_wait
                   && int'(u_dut.head_flow) == traffic_flow(dest, cls)) && waited_cycles < 1000) begin
            @(posedge clk);
            waited_cycles++;
          end
        end
        $display("[%0d] FLOW_RESET %0d/%0d without the fence", traffic_tick, dest, cls);
        traffic_flow_reset(dest, cls, 1'b0);
      end
      repeat (2000) @(posedge clk);

      // stop the frames to the destination, fence, wait for the drain, reset
      traffic_avoid_dest = dest;
      while (head_presented.size() != 0 || (frame_busy && frame_dest == dest)) @(posedge clk);
      traffic_flow_reset(dest, cls, 1'b1);
      waited_cycles = 0;
      while (!drained[dest]) begin
        @(posedge clk);
        if (++waited_cycles > 20000) fail($sformatf("DRAINED bit %0d never read 1", dest));
      end
      protocol_flow = -1;
      $display("[%0d] fenced, drained after %0d cycles, FLOW_RESET %0d/%0d", traffic_tick,
               waited_cycles, dest, cls);
      traffic_flow_reset(dest, cls, 1'b0);
      repeat (2 * IDLE_PERIOD) @(posedge clk);
      traffic_avoid_dest = -1;
      repeat (2000) @(posedge clk);

      if (heads_after_reset[traffic_flow(dest, cls)] == 0) fail("no head after the fenced reset");
      if (first_mode_after_reset[traffic_flow(dest, cls)] != MODE_OPEN) begin
        fail($sformatf("first head after the fenced reset sent %s",
                       first_mode_after_reset[traffic_flow(dest, cls)].name()));
      end
      if (resets_meeting_wait == 0) fail("no reset found a head of its flow waiting");
      traffic_finish();
      $display("%0d frames, %0d PROTOCOL reports for the flow reset without the fence",
               frames_made, protocol_reports);
      $display("%0d of 4 resets without the fence found a head of the flow waiting",
               resets_meeting_wait);
      $display("TEST PASSED");
      $finish;
    end
  end

  // A FAIR write that arrives while a head loaded under the old value waits to be sent, in
  // rounds to the new value and back. Each round first saturates to the old window.
  initial begin
    if (test_name == "fair_grow" || test_name == "fair_grow_far" || test_name == "fair_shrink")
    begin
      logic [31:0] from;
      logic [31:0] to;
      case (test_name)
        "fair_grow": begin
          from = 32'h0008_0FFF;
          to   = 32'h0010_0FFF;
        end
        "fair_grow_far": begin
          from = 32'h0008_0FFF;
          to   = 32'h0040_0008;
        end
        default: begin
          from = 32'h0020_0FFF;
          to   = 32'h001F_0FFF;
        end
      endcase
      traffic_setup(100, 4, 5, 40, 100);
      fair_drive = from;
      wait (rst_n);
      @(posedge clk);
      traffic_on = 1'b1;

      for (int round = 0; round < 12; round++) begin
        stamp_late_max = 0;
        repeat (200) @(posedge clk);
        if (stamp_late_max < fair_window_of(from) - 1) begin
          fail($sformatf("round %0d: heads stamped at most %0d epochs late under FAIR %08h",
                         round, stamp_late_max, from));
        end
        fair_write_beside_head(to);
        heads_since_mark = 0;
        repeat (200) @(posedge clk);
        if (heads_since_mark < 40) begin
          fail($sformatf("round %0d: %0d heads under FAIR %08h", round, heads_since_mark, to));
        end
        fair_write_beside_head(from);
      end
      traffic_finish();
      $display("%0d frames in 12 rounds of FAIR %08h and %08h", frames_made, from, to);
      $display("TEST PASSED");
      $finish;
    end
  end

  // A reset of one rising edge under saturation with the fair share rule on.
  initial begin
    if (test_name == "reset_one_edge") begin
      int unsigned frames_before;
      traffic_setup(100, 6, 5, 40, 100);
      fair_drive = (32'(FAIR_WINDOW_RESET) << FAIR_WINDOW) | 32'(FAIR_PERIOD_RESET);
      wait (rst_n);
      @(posedge clk);
      traffic_on = 1'b1;
      repeat (500) @(posedge clk);
      if (stamp_late_max < fair_window_of(fair_drive) / 2) begin
        fail($sformatf("heads stamped at most %0d epochs late before the reset", stamp_late_max));
      end

      $display("[%0d] reset for one edge after %0d heads", traffic_tick, heads_seen);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      frames_made = 0;
      heads_seen = 0;
      @(posedge clk);
      repeat (500) @(posedge clk);
      if (heads_seen < 100) fail($sformatf("%0d heads after the reset", heads_seen));
      traffic_finish();
      $display("%0d frames after the reset", frames_made);
      $display("TEST PASSED");
      $finish;
    end
  end
