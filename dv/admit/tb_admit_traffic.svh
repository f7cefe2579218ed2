  // Frames made while the test runs, at a chosen load, mostly to one flow when a focus is set.
  // The flow reset and fair share tests below steer them and make their own checks.
  localparam int unsigned STALL_BOUND = 4000;

  bit          traffic_on;
  int unsigned traffic_load;
  int          focus_dest = -1;
  int unsigned focus_cls;
  int          avoid_dest = -1;
  int unsigned frames_made;
  int unsigned stall_cycles;
  int unsigned resets_meeting_wait;

  function automatic packet_t traffic_packet();
    packet_t pkt;
    if (focus_dest >= 0 && avoid_dest < 0 && $urandom_range(99) < 80) begin
      pkt.dest = focus_dest;
      pkt.cls  = ($urandom_range(3) == 0) ? focus_cls + 1 : focus_cls;
    end else begin
      do pkt.dest = $urandom_range(NODES - 1); while (int'(pkt.dest) == avoid_dest);
      pkt.cls = $urandom_range(NUM_CLASSES - 1);
    end
    pkt.len = $urandom_range(max_len, 1);
    pkt.gap = (traffic_load >= 100) ? 0 :
        $urandom_range(2 * pkt.len * (100 - traffic_load) / traffic_load);
    return pkt;
  endfunction

  always @(posedge clk) begin
    if (traffic && rst_n) begin
      if (traffic_on && to_send.size() < 2) begin
        to_send.push_back(traffic_packet());
        frames_made++;
      end
      if (inject.valid && !inject.ready) begin
        stall_cycles++;
        if (stall_cycles > STALL_BOUND) fail($sformatf("TREADY low for %0d cycles", stall_cycles));
      end else begin
        stall_cycles = 0;
      end
    end
  end

  task automatic traffic_setup(int unsigned load, int unsigned len, int unsigned ack_low,
                               int unsigned ack_high, int unsigned credit_percent);
    traffic_load = load;
    max_len = len;
    ack_min = ack_low;
    ack_max = ack_high;
    credit_hold_percent = 100 - credit_percent;
    gap_percent = 0;
    frames_made = 0;
    resets_meeting_wait = 0;
  endtask

  // every frame made has been sent and answered, and every destination reads drained
  task automatic traffic_finish();
    traffic_on = 1'b0;
    for (int wait_cycles = 0; to_send.size() != 0 || acks.size() != 0 || grants.size() != 0
         || link.valid || space_in.valid || credit_due.size() != 0; wait_cycles++) begin
      if (wait_cycles > 20000) fail("traffic did not drain");
      @(posedge clk);
    end
    repeat (DRAIN_SETTLE + 2) @(posedge clk);
    if (drained[NODES-1:0] != '1) begin
      fail($sformatf("DRAINED reads %04h with every packet acknowledged", drained[NODES-1:0]));
    end
    if (packets_out != frames_made || counts[CNT_RX_DROPS] != 0) begin
      fail($sformatf("%0d frames made, %0d heads sent, %0d dropped", frames_made, packets_out,
                     counts[CNT_RX_DROPS]));
    end
    check_leases();
  endtask

  task automatic traffic_flow_reset(int unsigned dest, int unsigned cls, bit fence);
    flow_reset_drive <= '{valid: !fence, src: NODE_W'(NODE_ID), dest: NODE_W'(dest),
                          cls: CLASS_W'(cls), fence: fence};
    @(posedge clk);
    if (!fence && u_dut.head_staged && !u_dut.head_fits
        && int'(u_dut.head_flow) == int'(dest * NUM_CLASSES + cls)) begin
      resets_meeting_wait++;
    end
    flow_reset_drive <= '0;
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

  // A flow reset without the fence while frames of the flow wait at admission for space,
  // then the fenced procedure on the same flow.
  task automatic run_reset_unfenced();
    int unsigned dest;
    int unsigned cls;
    int unsigned waited_cycles;
    longint reset_cycle;
    dest = 14;
    cls  = 2;
    traffic_setup(70, 40, 30, 250, 70);
    focus_dest = dest;
    focus_cls = cls;
    wanted_percent = 40;
    protocol_flow = int'(dest * NUM_CLASSES + cls);
    traffic_on = 1'b1;

    repeat ($urandom_range(900, 600)) @(posedge clk);
    for (int round = 0; round < 4; round++) begin
      if (round != 0) repeat ($urandom_range(250, 150)) @(posedge clk);
      if (round % 2 == 0) begin
        waited_cycles = 0;
        while (!(u_dut.head_staged && !u_dut.head_fits
                 && int'(u_dut.head_flow) == int'(dest * NUM_CLASSES + cls))
               && waited_cycles < 3000) begin
          @(posedge clk);
          waited_cycles++;
        end
      end
      $display("[%0d] FLOW_RESET %0d/%0d without the fence", cycle, dest, cls);
      traffic_flow_reset(dest, cls, 1'b0);
    end
    repeat (2000) @(posedge clk);

    // stop the frames to the destination, fence, wait for the drain, reset
    avoid_dest = dest;
    while (to_send.size() != 0 && to_send[0].dest == dest || to_send.size() > 1
           && to_send[1].dest == dest || u_dut.stage_valid && int'(u_dut.space_dest_q) == dest)
      @(posedge clk);
    traffic_flow_reset(dest, cls, 1'b1);
    waited_cycles = 0;
    while (!drained[dest]) begin
      @(posedge clk);
      if (++waited_cycles > 20000) fail($sformatf("DRAINED bit %0d never read 1", dest));
    end
    protocol_flow = FLOWS;
    $display("[%0d] fenced, drained after %0d cycles, FLOW_RESET %0d/%0d", cycle, waited_cycles,
             dest, cls);
    traffic_flow_reset(dest, cls, 1'b0);
    reset_cycle = cycle;
    avoid_dest = -1;
    repeat (2000) @(posedge clk);
    begin
      int found;
      found = -1;
      for (int index = heads.size() - 1; index >= 0; index--) begin
        if (heads[index].cycle > reset_cycle && heads[index].dest == dest && heads[index].cls == cls)
          found = index;
      end
      if (found < 0) fail("no head after the fenced reset");
      if (heads[found].seq != 0 || heads[found].mode != MODE_OPEN) begin
        fail($sformatf("first head after the fenced reset sent %0d %s", heads[found].seq,
                       heads[found].mode.name()));
      end
    end
    if (resets_meeting_wait == 0) fail("no reset found a head of its flow waiting");
    traffic_finish();
    $display("%0d frames, %0d PROTOCOL reports for the flow reset without the fence",
             frames_made, protocol_seen);
    $display("%0d of 4 resets without the fence found a head of the flow waiting",
             resets_meeting_wait);
  endtask

  // A FAIR write that arrives while a head loaded under the old value waits to be sent, in
  // rounds to the new value and back. Each round first saturates to the old window.
  task automatic run_fair();
    logic [31:0] from;
    logic [31:0] to;
    int unsigned heads_before;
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
    traffic_on = 1'b1;
    for (int round = 0; round < 12; round++) begin
      stamp_late_max = 0;
      repeat (200) @(posedge clk);
      if (stamp_late_max < fair_window_of(from) - 1) begin
        fail($sformatf("round %0d: heads stamped at most %0d epochs late under FAIR %08h",
                       round, stamp_late_max, from));
      end
      fair_write_beside_head(to);
      heads_before = packets_out;
      repeat (200) @(posedge clk);
      if (packets_out - heads_before < 40) begin
        fail($sformatf("round %0d: %0d heads under FAIR %08h", round, packets_out - heads_before,
                       to));
      end
      fair_write_beside_head(from);
    end
    traffic_finish();
    $display("%0d frames in 12 rounds of FAIR %08h and %08h", frames_made, from, to);
  endtask

  // A reset of one rising edge under saturation with the fair share rule on.
  task automatic run_reset_one_edge();
    traffic_setup(100, 6, 5, 40, 100);
    fair_drive = (32'(FAIR_WINDOW_RESET) << FAIR_WINDOW) | 32'(FAIR_PERIOD_RESET);
    traffic_on = 1'b1;
    repeat (500) @(posedge clk);
    if (stamp_late_max < fair_window_of(fair_drive) / 2) begin
      fail($sformatf("heads stamped at most %0d epochs late before the reset", stamp_late_max));
    end
    $display("[%0d] reset for one edge after %0d heads", cycle, packets_out);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    frames_made = to_send.size();
    packets_out = 0;
    foreach (counts[index]) counts[index] = 0;
    repeat (500) @(posedge clk);
    if (packets_out < 100) fail($sformatf("%0d heads after the reset", packets_out));
    traffic_finish();
    $display("%0d frames after the reset", frames_made);
  endtask

  task automatic run_traffic();
    @(posedge clk);
    case (test_name)
      "reset_unfenced": run_reset_unfenced();
      "reset_one_edge": run_reset_one_edge();
      default: run_fair();
    endcase
  endtask
