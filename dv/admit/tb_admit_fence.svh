  // Directed tests of the table faults: words lost in both copies, fences, the drain status,
  // flow resets beside a head and a write-back that waits. Frames and acknowledgements go
  // through the queues of the bench, every packet costs 2 pages and is acknowledged by the
  // test, so the space at each destination stays within the standing share.
  localparam int unsigned SENT_CODE_W = SEQ_W + 8 + secded_check_w(SEQ_W + 8);
  localparam int unsigned COUNTS_CODE_W = 8 + secded_check_w(8);

  int unsigned fault_drops;
  int unsigned fault_uncorrected;
  int unsigned fault_corrected;

  always @(posedge clk) begin
    if (rst_n) begin
      fault_drops += stat.inc[CNT_RX_DROPS];
      fault_uncorrected += stat.inc[CNT_ECC_UNCORRECTED];
      fault_corrected += stat.inc[CNT_ECC_CORRECTED];
    end
  end

  task automatic frame(int unsigned dest, int unsigned cls, int unsigned len);
    send_packet(dest, cls, len);
    for (int wait_cycles = 0; to_send.size() != 0; wait_cycles++) begin
      if (wait_cycles == 2000) fail($sformatf("frame to %0d/%0d not taken", dest, cls));
      @(negedge clk);
    end
  endtask

  task automatic ack(int unsigned dest, int unsigned cls, int unsigned pages = 2);
    give_ack(dest, cls, pages);
    repeat (5) @(negedge clk);
  endtask

  task automatic damage(string ram);
    int code_w;
    code_w = (ram == "u_sent_head") ? SENT_CODE_W : COUNTS_CODE_W;
    for (int copy = 0; copy < 2; copy++) begin
      int flip_a;
      int flip_b;
      flip_a = $urandom_range(code_w - 1);
      do flip_b = $urandom_range(code_w - 1); while (flip_b == flip_a);
      if (phk_fault_add($sformatf("u_dut.%s.gen_copy[%0d].u_ram", ram, copy), 0, 0, 0, flip_a,
                        flip_b) < 0) begin
        fail("no free fault slot");
      end
    end
  endtask

  task automatic flow_reset(int unsigned dest, int unsigned cls);
    flow_reset_drive = '{valid: 1'b1, src: NODE_W'(NODE_ID), dest: NODE_W'(dest),
                         cls: CLASS_W'(cls), fence: 1'b0};
    @(negedge clk);
    flow_reset_drive = '0;
    repeat (4) @(negedge clk);
  endtask

  // the fence command of a FLOW_FENCE write keeps the reset bit low
  task automatic fence_stop(int unsigned src, int unsigned dest, int unsigned cls);
    flow_reset_drive = '{valid: 1'b0, src: NODE_W'(src), dest: NODE_W'(dest),
                         cls: CLASS_W'(cls), fence: 1'b1};
    @(negedge clk);
    flow_reset_drive = '0;
    repeat (4) @(negedge clk);
  endtask

  task automatic expect_head(int unsigned dest, int unsigned cls, int unsigned seq, mode_e mode);
    head_t head;
    repeat (8) @(negedge clk);
    if (heads.size() == 0) fail($sformatf("no head sent for flow %0d/%0d", dest, cls));
    head = heads.pop_front();
    if (head.dest != dest || head.cls != cls || head.seq != seq || head.mode != mode) begin
      fail($sformatf("head %0d/%0d seq %0d mode %s sent, expected %0d/%0d seq %0d mode %s",
                     head.dest, head.cls, head.seq, head.mode.name(), dest, cls, seq,
                     mode.name()));
    end
  endtask

  task automatic expect_event(err_kind_e kind, logic [DETAIL_W-1:0] detail);
    err_evt_t event_seen;
    repeat (8) @(negedge clk);
    if (events.size() == 0) fail($sformatf("no %s event", kind.name()));
    event_seen = events.pop_front();
    void'(event_cycle.pop_front());
    if (event_seen.kind != kind || event_seen.detail != detail) begin
      fail($sformatf("%s event with detail %h, expected %s with %h", event_seen.kind.name(),
                     event_seen.detail, kind.name(), detail));
    end
  endtask

  task automatic expect_quiet(string step);
    repeat (8) @(negedge clk);
    if (heads.size() != 0) begin
      fail($sformatf("%s: head of %0d/%0d seq %0d sent", step, heads[0].dest, heads[0].cls,
                     heads[0].seq));
    end
    if (events.size() != 0) begin
      fail($sformatf("%s: %s event with detail %h", step, events[0].kind.name(),
                     events[0].detail));
    end
  endtask

  function automatic int unsigned count_events(logic [DETAIL_W-1:0] detail);
    int unsigned count = 0;
    foreach (events[index]) begin
      if (events[index].kind == ERR_FLOW_FENCED && events[index].detail == detail) count++;
    end
    return count;
  endfunction

  // the start reports of one burst, one per cycle in the order given and nothing else
  task automatic expect_starts(string step, logic [DETAIL_W-1:0] details[]);
    if (events.size() != details.size()) begin
      fail($sformatf("%s: %0d events, expected %0d start reports", step, events.size(),
                     details.size()));
    end
    foreach (details[index]) begin
      if (events[index].kind != ERR_FLOW_FENCED || events[index].detail != details[index]) begin
        fail($sformatf("%s: event %0d is %s with detail %h, expected FLOW_FENCED with %h", step,
                       index, events[index].kind.name(), events[index].detail, details[index]));
      end
      if (event_cycle[index] != event_cycle[0] + index) begin
        fail($sformatf("%s: start %0d reported %0d cycles after the first", step, index,
                       event_cycle[index] - event_cycle[0]));
      end
    end
    events.delete();
    event_cycle.delete();
  endtask

  task automatic expect_drained(string step, logic [NODES-1:0] want);
    repeat (DRAIN_SETTLE) @(negedge clk);
    if (drained[NODES-1:0] !== want) begin
      fail($sformatf("%s: drain status %h, expected %h", step, drained[NODES-1:0], want));
    end
    if (drained[MAX_NODES-1:NODES] != '0) fail("drain status set beyond the mesh");
  endtask

  function automatic logic [NODES-1:0] busy(int unsigned dests[]);
    logic [NODES-1:0] status = '1;
    foreach (dests[index]) status[dests[index]] = 1'b0;
    return status;
  endfunction

  // A frame pushed in one cycle is offered in the next and decided in the one after, so a
  // delay of 1 puts a command in the cycle the head is loaded and 2 in its decision.
  task automatic frame_and_command(int unsigned dest, int unsigned cls, int delay, bit fence);
    fork
      begin
        if (delay < 0) repeat (-delay) @(negedge clk);
        send_packet(dest, cls, 1);
      end
      begin
        if (delay > 0) repeat (delay) @(negedge clk);
        flow_reset_drive = '{valid: !fence, src: NODE_W'(NODE_ID), dest: NODE_W'(dest),
                             cls: CLASS_W'(cls), fence: fence};
        @(negedge clk);
        flow_reset_drive = '0;
      end
    join
    repeat (12) @(negedge clk);
  endtask

  // a fresh head and an acknowledgement whose read finds the lost word, offset in cycles
  task automatic meet_ack(int unsigned dest, int unsigned cls, int offset);
    fork
      begin
        if (offset > 0) repeat (offset) @(negedge clk);
        send_packet(dest, cls, 1);
      end
      begin
        if (offset < 0) repeat (-offset) @(negedge clk);
        give_ack(dest, cls, 2);
      end
    join
    repeat (12) @(negedge clk);
  endtask

  task automatic run_fence();
    // flow 9/1 fenced by a head read of the sent table
    frame(9, 1, 2);
    expect_head(9, 1, 0, MODE_OPEN);
    ack(9, 1);
    damage("u_sent_head");
    frame(9, 1, 1);
    expect_head(9, 1, 1, MODE_OPEN);
    frame(9, 1, 3);
    expect_event(ERR_FLOW_FENCED, 16'h0918);
    expect_quiet("frame that found the lost word");
    frame(9, 1, 2);
    expect_event(ERR_FLOW_FENCED, 16'h0910);
    expect_quiet("later frame of the fenced flow");

    // acknowledgements of the fenced flow are absorbed, one with nothing outstanding included,
    // and their space parts are applied
    ack(9, 1);
    ack(9, 1, 0);
    expect_quiet("acknowledgements of the fenced flow");
    if (used_at(9) != 0) fail($sformatf("%0d pages used at 9 after the acknowledgements", used_at(9)));

    // another flow of the class keeps its numbers and modes
    frame(3, 1, 4);
    expect_head(3, 1, 0, MODE_OPEN);
    frame(3, 1, 2);
    expect_head(3, 1, 1, MODE_ORDERED);
    ack(3, 1);
    ack(3, 1);
    expect_quiet("acknowledgements of the other flow");

    // the reset restarts the fenced flow at number 0
    flow_reset(9, 1);
    frame(9, 1, 2);
    expect_head(9, 1, 0, MODE_OPEN);
    ack(9, 1);
    frame(9, 1, 1);
    expect_head(9, 1, 1, MODE_OPEN);
    ack(9, 1);
    expect_quiet("reset flow");

    // Flow 12/2 is fenced by an acknowledgement read while a head of it waits for space. The
    // head is dropped, and the request it made stays outstanding.
    auto_grant = 1'b0;
    frame(12, 2, 1);
    expect_head(12, 2, 0, MODE_OPEN);
    damage("u_acked_ack");
    ack(12, 2);
    frame(12, 2, 2);
    expect_head(12, 2, 1, MODE_OPEN);
    frame(12, 2, 1);
    expect_head(12, 2, 2, MODE_ORDERED);
    send_packet(12, 2, 40);
    repeat (30) @(negedge clk);
    if (!inject.valid || inject.ready || !asking[12]) fail("head of 12/2 does not wait for space");
    if (last_need[12] != SHARE) fail($sformatf("need %0d at 12", last_need[12]));
    ack(12, 2);
    expect_event(ERR_FLOW_FENCED, 16'h0C29);
    expect_event(ERR_FLOW_FENCED, 16'h0C20);
    expect_quiet("waiting head of the fenced flow");
    wait (to_send.size() == 0);
    give_grant(12);
    repeat (8) @(negedge clk);
    if (lease_at(12) != SHARE || u_dut.asked_q[12]) fail("grant of the dropped head not taken");

    // the last packet of the fenced flow frees its space, and its read counts again
    ack(12, 2);
    expect_event(ERR_ECC_DOUBLE, 16'h0039);
    if (used_at(12) != 0) fail("space of the fenced flow kept");
    frame(12, 3, 1);
    expect_head(12, 3, 0, MODE_OPEN);
    frame(12, 3, 1);
    expect_head(12, 3, 1, MODE_ORDERED);
    ack(12, 3);
    ack(12, 3);
    flow_reset(12, 2);
    frame(12, 2, 1);
    expect_head(12, 2, 0, MODE_OPEN);
    ack(12, 2);
    expect_quiet("end");

    if (fault_drops != 3) fail($sformatf("RX_DROPS counted %0d frames, expected 3", fault_drops));
    if (fault_uncorrected != 4) begin
      fail($sformatf("ECC_UNCORRECTED counted %0d reads, expected 4", fault_uncorrected));
    end
    $display("fence: 3 frames dropped, 4 lost reads counted, events as expected");
  endtask

  task automatic run_fence_pair();
    int unsigned drops_before;
    int unsigned quad_dests[4] = '{2, 10, 6, 14};

    // the head meets the lost acknowledgement read at offsets -1, 0 and +1
    for (int offset = -1; offset <= 1; offset++) begin
      int unsigned cls;
      logic [DETAIL_W-1:0] start_detail;
      logic [DETAIL_W-1:0] drop_detail;
      cls = offset + 1;
      start_detail = {8'd12, 4'(cls), 1'b1, 3'd1};
      drop_detail = {8'd12, 4'(cls), 4'd0};
      frame(12, cls, 1);
      expect_head(12, cls, 0, MODE_OPEN);
      damage("u_acked_ack");
      ack(12, cls);
      frame(12, cls, 1);
      expect_head(12, cls, 1, MODE_OPEN);
      expect_quiet("set-up");

      drops_before = fault_drops;
      meet_ack(12, cls, offset);
      if (count_events(start_detail) != 1) begin
        fail($sformatf("offset %0d: %0d start reports for 12/%0d", offset,
                       count_events(start_detail), cls));
      end
      if (heads.size() != 0) begin
        // a head sent beside the lost read keeps the next number and a legal mode
        if (heads[0].seq != 2 || heads[0].mode != MODE_ORDERED) begin
          fail($sformatf("offset %0d: head sent with seq %0d mode %s", offset, heads[0].seq,
                         heads[0].mode.name()));
        end
        if (fault_drops != drops_before) fail("head both sent and dropped");
        $display("offset %0d: head sent as seq 2 ordered", offset);
        void'(heads.pop_front());
        ack(12, cls);
      end else begin
        if (fault_drops != drops_before + 1 || count_events(drop_detail) != 1) begin
          fail($sformatf("offset %0d: head neither sent nor dropped and reported", offset));
        end
        $display("offset %0d: head dropped", offset);
      end
      events.delete();
      event_cycle.delete();

      // the flow stays fenced and its space at 12 is free again
      frame(12, cls, 1);
      expect_event(ERR_FLOW_FENCED, drop_detail);
      expect_quiet("later frame");
      if (used_at(12) != 0) fail("space at 12 still used");
      frame(12, 3, 1);
      expect_head(12, 3, offset + 1, MODE_OPEN);
      ack(12, 3);
      expect_quiet("other class");
    end

    // two flows lose a word in one cycle
    frame(9, 3, 1);
    expect_head(9, 3, 0, MODE_OPEN);
    ack(9, 3);
    frame(12, 3, 1);
    expect_head(12, 3, 3, MODE_OPEN);
    damage("u_acked_ack");
    ack(12, 3);
    frame(12, 3, 1);
    expect_head(12, 3, 4, MODE_OPEN);
    damage("u_sent_head");
    frame(9, 3, 1);
    expect_head(9, 3, 1, MODE_OPEN);
    ack(9, 3);
    expect_quiet("set-up of the pair");
    drops_before = fault_drops;
    send_packet(9, 3, 1);
    give_ack(12, 3, 2);
    repeat (12) @(negedge clk);
    if (fault_drops != drops_before + 1) fail("frame of 9/3 not dropped");

    // the head's start is reported first and the acknowledgement's start in the next cycle
    expect_starts("pair", '{{8'd9, 4'd3, 4'b1000}, {8'd12, 4'd3, 4'b1001}});
    frame(12, 3, 1);
    expect_event(ERR_FLOW_FENCED, {8'd12, 4'd3, 4'd0});
    expect_quiet("12/3 after the pair");

    // Two more starts meet the waiting one: heads of 2/0 and 10/0 in consecutive cycles, each
    // beside an acknowledgement of 6/0 and then 14/0, all four words lost.
    foreach (quad_dests[index]) begin
      frame(quad_dests[index], 0, 1);
      expect_head(quad_dests[index], 0, 0, MODE_OPEN);
      if (index < 2) begin
        ack(quad_dests[index], 0);
        damage("u_sent_head");
      end else begin
        damage("u_acked_ack");
        ack(quad_dests[index], 0);
      end
      frame(quad_dests[index], 0, 1);
      expect_head(quad_dests[index], 0, 1, MODE_OPEN);
    end
    expect_quiet("set-up of the quad");
    drops_before = fault_drops;
    send_packet(2, 0, 1);
    send_packet(10, 0, 1);
    give_ack(6, 0, 2);
    give_ack(14, 0, 2);
    repeat (12) @(negedge clk);
    if (fault_drops != drops_before + 2) fail("frames of 2/0 and 10/0 not both dropped");

    // 6/0 waits a cycle and 10/0 another, while the start of 14/0 is lost as specified
    expect_starts("quad", '{{8'd2, 4'd0, 4'b1000}, {8'd6, 4'd0, 4'b1001}, {8'd10, 4'd0, 4'b1000}});
    frame(14, 0, 1);
    expect_event(ERR_FLOW_FENCED, {8'd14, 4'd0, 4'd0});
    expect_quiet("14/0 after the quad");

    // the packets still outstanding at 2 and 10 are acknowledged into their fenced flows
    ack(2, 0);
    ack(10, 0);
    expect_quiet("end");
    $display("fence_pair: %0d frames dropped, %0d lost reads counted", fault_drops,
             fault_uncorrected);
  endtask

  task automatic run_drain();
    int unsigned drops_before;
    expect_drained("after reset", '1);

    // flow 9/1 loses its sent word while 9/2 runs beside it
    frame(9, 1, 2);
    expect_head(9, 1, 0, MODE_OPEN);
    expect_drained("9/1 sent", busy('{9}));
    ack(9, 1);
    expect_drained("9/1 acknowledged", '1);
    damage("u_sent_head");
    frame(9, 1, 1);
    expect_head(9, 1, 1, MODE_OPEN);
    frame(9, 1, 2);
    expect_event(ERR_FLOW_FENCED, 16'h0918);
    frame(9, 2, 3);
    expect_head(9, 2, 0, MODE_OPEN);
    frame(3, 0, 1);
    expect_head(3, 0, 0, MODE_OPEN);
    expect_quiet("fence of 9/1");
    expect_drained("9/1 fenced, 9/2 and 3/0 sent", busy('{9, 3}));

    // the drain of 9 waits for the packet of the fenced flow, whose counts are lost
    ack(9, 2);
    expect_drained("9/2 acknowledged", busy('{9, 3}));
    ack(9, 1);
    expect_quiet("absorbed acknowledgement");
    expect_drained("9/1 acknowledged", busy('{3}));

    // 3/0 is stopped by the fence command with an ordered packet outstanding
    frame(3, 0, 2);
    expect_head(3, 0, 1, MODE_ORDERED);
    fence_stop(NODE_ID, 3, 0);
    drops_before = fault_drops;
    frame(3, 0, 2);
    expect_event(ERR_FLOW_FENCED, 16'h0300);
    expect_quiet("frame of the stopped flow");
    if (fault_drops != drops_before + 1) fail("frame of the stopped flow not dropped");
    frame(3, 1, 1);
    expect_head(3, 1, 0, MODE_OPEN);
    ack(3, 0);
    ack(3, 1);
    expect_quiet("acknowledgements to 3");
    expect_drained("ordered packet of 3/0 outstanding", busy('{3}));
    ack(3, 0);
    expect_quiet("last acknowledgement of the stopped flow");
    expect_drained("3 drained", '1);

    // the reset restarts both flows at number 0
    flow_reset(9, 1);
    flow_reset(3, 0);
    frame(9, 1, 1);
    expect_head(9, 1, 0, MODE_OPEN);
    frame(3, 0, 1);
    expect_head(3, 0, 0, MODE_OPEN);
    frame(3, 0, 1);
    expect_head(3, 0, 1, MODE_ORDERED);
    expect_drained("restarted flows", busy('{9, 3}));
    ack(9, 1);
    ack(3, 0);
    ack(3, 0);
    expect_quiet("restarted flows acknowledged");
    expect_drained("restarted flows acknowledged", '1);

    // fence commands for another source or a destination beyond the mesh change nothing
    fence_stop(NODE_ID + 1, 4, 0);
    fence_stop(NODE_ID, NODES + 4, 0);
    frame(4, 0, 1);
    expect_head(4, 0, 0, MODE_OPEN);
    ack(4, 0);
    expect_quiet("commands for other flows");

    // heads of 12/2 that are loaded with the reset, and decided with it
    frame(12, 2, 1);
    expect_head(12, 2, 0, MODE_OPEN);
    ack(12, 2);
    frame(12, 2, 1);
    expect_head(12, 2, 1, MODE_OPEN);
    ack(12, 2);
    fence_stop(NODE_ID, 12, 2);
    frame_and_command(12, 2, 1, 1'b0);
    expect_head(12, 2, 0, MODE_OPEN);
    expect_quiet("head loaded with the reset");
    ack(12, 2);
    fence_stop(NODE_ID, 12, 2);
    drops_before = fault_drops;
    frame_and_command(12, 2, 2, 1'b0);
    expect_event(ERR_FLOW_FENCED, 16'h0C20);
    expect_quiet("head decided with the reset");
    if (fault_drops != drops_before + 1) fail("head decided with the reset not dropped");
    frame(12, 2, 1);
    expect_head(12, 2, 0, MODE_OPEN);
    ack(12, 2);
    expect_quiet("end");
    expect_drained("end", '1);

    if (fault_drops != 3) fail($sformatf("RX_DROPS counted %0d frames, expected 3", fault_drops));
    $display("drain: %0d frames dropped, %0d lost reads counted", fault_drops, fault_uncorrected);
  endtask

  // A flow fenced by a lost acknowledged word is reset with a fresh head of it presented from
  // three cycles before the reset to three after, the same cycle last.
  task automatic run_reset_edge();
    int unsigned faults;
    int unsigned dest_list[7] = '{12, 9, 3, 2, 11, 7, 14};
    int offset_list[7] = '{-3, -2, -1, 1, 2, 3, 0};
    faults = 0;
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

      // packets 0 and 1 sent, the first acknowledgement writes the acknowledged word damaged
      // in both copies and the second finds it lost
      frame(dest, cls, 1);
      expect_head(dest, cls, 0, MODE_OPEN);
      damage("u_acked_ack");
      ack(dest, cls);
      frame(dest, cls, 1);
      expect_head(dest, cls, 1, MODE_OPEN);
      events.delete();
      ack(dest, cls);
      repeat (8) @(negedge clk);
      if (count_events(start_detail) != 1) begin
        fail($sformatf("flow %0d/%0d not fenced by its lost word", dest, cls));
      end
      events.delete();
      event_cycle.delete();

      // the offset counts from the frame's load cycle, as the old bench presented it
      drops_before = fault_drops;
      frame_and_command(dest, cls, 1 - offset, 1'b0);
      if (heads.size() != 0) begin
        head_t head;
        head = heads.pop_front();
        if (head.seq != 0 || head.mode != MODE_OPEN) begin
          $display("offset %0d: head of %0d/%0d sent with seq %0d mode %s after the reset", offset,
                   dest, cls, head.seq, head.mode.name());
          faults++;
          continue;
        end
        $display("offset %0d: head sent as seq 0 open", offset);
        ack(dest, cls);
        frame(dest, cls, 1);
        expect_head(dest, cls, 1, MODE_OPEN);
        ack(dest, cls);
      end else begin
        if (fault_drops != drops_before + 1 || count_events(drop_detail) != 1) begin
          fail($sformatf("offset %0d: head neither sent nor dropped and reported", offset));
        end
        $display("offset %0d: head dropped as fenced", offset);
        frame(dest, cls, 1);
        expect_head(dest, cls, 0, MODE_OPEN);
        ack(dest, cls);
      end
      events.delete();
      event_cycle.delete();
    end
    if (faults != 0) begin
      fail($sformatf("%0d of 7 offsets sent a head of the reset flow with an old number", faults));
    end
  endtask

  // The acknowledged word of flow 9/1 in the head RAM is damaged in copy 0 and found by a head,
  // and a stream of acknowledgements of other flows writes that RAM every cycle, so the
  // write-back waits. Copy 1 is then damaged as well, and the next head of 9/1 must take the
  // value held for the write-back instead of fencing the flow.
  localparam int unsigned PENDING_DEST = 9;
  localparam int unsigned PENDING_CLASS = 1;
  localparam int unsigned PENDING_FLOW = PENDING_DEST * NUM_CLASSES + PENDING_CLASS;

  function automatic logic [COUNTS_CODE_W-1:0] pending_flips();
    int unsigned first;
    int unsigned second;
    first = $urandom_range(COUNTS_CODE_W - 1);
    second = $urandom_range(COUNTS_CODE_W - 2);
    if (second >= first) second++;
    return (COUNTS_CODE_W'(1) << first) | (COUNTS_CODE_W'(1) << second);
  endfunction

  task automatic run_pending_lost();
    int unsigned others[$] = '{2, 3, 4, 6, 7, 8, 10, 11, 12, 13, 14, 15};
    bit pending_at_second_head;

    // 9/1 sends and has acknowledged packets 0 and 1
    for (int unsigned seq = 0; seq < 2; seq++) begin
      frame(PENDING_DEST, PENDING_CLASS, 1);
      expect_head(PENDING_DEST, PENDING_CLASS, seq, MODE_OPEN);
      ack(PENDING_DEST, PENDING_CLASS);
    end

    // one open packet outstanding in each of 48 other flows
    foreach (others[index]) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        frame(others[index], cls, 1);
        expect_head(others[index], cls, 0, MODE_OPEN);
      end
    end
    repeat (8) @(negedge clk);
    events.delete();
    if (fault_uncorrected != 0) fail("uncorrectable error before the damage");

    // copy 0 damaged, found by a head while the acknowledgements keep the RAM busy
    u_dut.u_acked_head.gen_copy[0].u_ram.memory[PENDING_FLOW] ^= pending_flips();
    foreach (others[index]) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) give_ack(others[index], cls, 2);
    end
    repeat (4) @(negedge clk);
    send_packet(PENDING_DEST, PENDING_CLASS, 1);
    repeat (10) @(negedge clk);
    if (!u_dut.u_acked_head.scrub_pending || int'(u_dut.u_acked_head.scrub_addr) != PENDING_FLOW) begin
      fail("write-back of the damaged word not waiting");
    end
    u_dut.u_acked_head.gen_copy[1].u_ram.memory[PENDING_FLOW] ^= pending_flips();
    repeat (2) @(negedge clk);
    send_packet(PENDING_DEST, PENDING_CLASS, 1);
    repeat (2) @(negedge clk);
    pending_at_second_head = u_dut.u_acked_head.scrub_pending &&
        (int'(u_dut.u_acked_head.scrub_addr) == PENDING_FLOW);
    wait (extra.size() == 0);
    if (!pending_at_second_head) fail("write-back done before the second head was read");
    expect_head(PENDING_DEST, PENDING_CLASS, 2, MODE_OPEN);
    expect_head(PENDING_DEST, PENDING_CLASS, 3, MODE_ORDERED);
    foreach (events[index]) begin
      if (events[index].kind == ERR_FLOW_FENCED) begin
        fail($sformatf("flow fenced with detail %h", events[index].detail));
      end
    end
    if (fault_drops != 0) fail($sformatf("%0d frames dropped", fault_drops));
    if (fault_uncorrected != 2) begin
      fail($sformatf("ECC_UNCORRECTED counted %0d reads, expected 2", fault_uncorrected));
    end

    // the write-back repairs both copies once the acknowledgements stop
    repeat (4) @(negedge clk);
    if (u_dut.u_acked_head.scrub_pending) fail("write-back still waiting after the stream");
    ack(PENDING_DEST, PENDING_CLASS);
    ack(PENDING_DEST, PENDING_CLASS);
    frame(PENDING_DEST, PENDING_CLASS, 1);
    expect_head(PENDING_DEST, PENDING_CLASS, 4, MODE_OPEN);
    ack(PENDING_DEST, PENDING_CLASS);
    if (fault_uncorrected != 2) fail("damaged word found again after its write-back");
    if (heads.size() != 0) fail("unexpected head sent");
    $display("pending_lost: no fence, 2 uncorrectable reads counted, word repaired");
  endtask

  task automatic run_directed();
    @(negedge clk);
    fault_drops = 0;
    fault_uncorrected = 0;
    fault_corrected = 0;
    out_hold_percent = 0;
    gap_percent = 0;
    repeat (3) @(negedge clk);
    case (test_name)
      "fence": run_fence();
      "fence_pair": run_fence_pair();
      "drain": run_drain();
      "reset_edge": run_reset_edge();
      "pending_lost": run_pending_lost();
      "epoch": run_epoch();
      default: fail($sformatf("no directed test %s", test_name));
    endcase
    repeat (20) @(negedge clk);
    if (grants.size() != 0 || extra.size() != 0) fail("messages left over");
    check_leases();
    for (int node = 0; node < NODES; node++) begin
      if (used_at(node) != 0) fail($sformatf("%0d pages still used at %0d", used_at(node), node));
    end
  endtask

  // One fault at a time in one copy of a flow table, under random traffic. Each is found at
  // most once, and every table and kind is found a few times.
  int          fault_slot = -1;
  int unsigned fault_table;
  bit          fault_double;
  int unsigned faults_applied[2][2];
  int unsigned faults_found[2][2];

  always @(posedge clk) begin
    if (rst_n && test_name == "ecc_tables") begin
      if (stat.err.valid && (stat.err.kind == ERR_ECC_SINGLE || stat.err.kind == ERR_ECC_DOUBLE))
      begin
        faults_found[stat.err.detail[0]][stat.err.kind == ERR_ECC_DOUBLE]++;
      end
      if (stat.err_seen[ERR_FLOW_FENCED]) fail("flow fenced by a fault in one copy");
      if (fault_slot >= 0 && phk_fault_was_applied(fault_slot) != 0) begin
        faults_applied[fault_table][fault_double]++;
        fault_slot = -1;
      end
      if (fault_slot < 0 && cycle % 40 == 0 && to_send.size() != 0) begin
        string ram;
        int unsigned which;
        int unsigned code_w;
        int flip_a;
        int flip_b;
        which = $urandom_range(3);
        fault_table = which % 2;
        fault_double = $urandom_range(1);
        case (which)
          0: ram = "u_sent_head";
          1: ram = "u_acked_head";
          2: ram = "u_sent_ack";
          default: ram = "u_acked_ack";
        endcase
        code_w = (which == 0) ? SENT_CODE_W : COUNTS_CODE_W;
        flip_a = $urandom_range(code_w - 1);
        flip_b = -1;
        if (fault_double) begin
          do flip_b = $urandom_range(code_w - 1); while (flip_b == flip_a);
        end
        fault_slot = phk_fault_add($sformatf("u_dut.%s.gen_copy[%0d].u_ram", ram, seed % 2), 0, 0,
                                   0, flip_a, flip_b);
        if (fault_slot < 0) fail("no free fault slot");
      end
    end
  end

  task automatic check_faults();
    int unsigned applied[2];
    int unsigned found[2];
    for (int kind = 0; kind < 2; kind++) begin
      applied[kind] = faults_applied[0][kind] + faults_applied[1][kind];
      found[kind] = faults_found[0][kind] + faults_found[1][kind];
    end
    $display("faults applied single %0d/%0d double %0d/%0d, found single %0d/%0d double %0d/%0d, counted %0d and %0d",
             faults_applied[0][0], faults_applied[1][0], faults_applied[0][1], faults_applied[1][1],
             faults_found[0][0], faults_found[1][0], faults_found[0][1], faults_found[1][1],
             counts[CNT_ECC_CORRECTED], counts[CNT_ECC_UNCORRECTED]);
    if (counts[CNT_ECC_CORRECTED] > applied[0] || counts[CNT_ECC_UNCORRECTED] > applied[1]
        || counts[CNT_ECC_CORRECTED] < found[0] || counts[CNT_ECC_UNCORRECTED] < found[1]) begin
      fail("table error counters do not match the faults");
    end
    for (int table_index = 0; table_index < 2; table_index++) begin
      if (faults_found[table_index][0] < 3 || faults_found[table_index][1] < 3) begin
        fail($sformatf("table %0d: %0d single and %0d double errors found", table_index,
                       faults_found[table_index][0], faults_found[table_index][1]));
      end
    end
  endtask
