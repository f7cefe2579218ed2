  // flow resets without the fence

  // Nothing a reset leaves behind may hold a port, so a port holds TREADY low only while its
  // head waits for a stopped sink or for the space of the packets ahead of it.
  localparam longint UNFENCED_HOLD_LIMIT = 20000;
  localparam int unsigned UNFENCED_FLITS = 1100;
  localparam int unsigned UNFENCED_AHEAD = 3;
  localparam int unsigned UNFENCED_TRIES = 8;
  localparam int unsigned UNFENCED_SETTLE = 2000;
  localparam int unsigned UNFENCED_TICK = 2000;
  localparam int unsigned UNFENCED_TICKS = 5;

  // A packet sent before the reset and decided after it is retired at its decision, so its
  // PROTOCOL report follows its landing within the decision and report pipeline.
  localparam int unsigned UNFENCED_STALE_LIMIT = 64;

  function automatic logic [31:0] unfenced_flow_word(int unsigned src, int unsigned dest, int unsigned cls);
    logic [31:0] word;
    word = '0;
    word[5:0] = 6'(src);
    word[13:8] = 6'(dest);
    word[17:16] = 2'(cls);
    return word;
  endfunction

  function automatic int unsigned unfenced_pick(int first, int second, int third = -1);
    int unsigned node;
    do node = $urandom_range(NODES - 1); while (int'(node) inside {first, second, third});
    return node;
  endfunction

  // background frames from every port but one, to every port but one
  bit background_on = 0;
  int background_skip = -1;
  int background_avoid = -1;
  int unsigned background_pct = 2;

  always @(posedge clk) begin
    int unsigned dest;
    if (background_on && env != null && !env.in_reset) begin
      for (int p = 0; p < NODES; p++) begin
        if (p == background_skip || env.drivers[p].pending.size() >= 2) continue;
        if ($urandom_range(99) >= background_pct) continue;
        do dest = $urandom_range(NODES - 1); while (int'(dest) == background_avoid);
        env.send(env.generators[p].make_directed(p, dest, $urandom_range(NUM_CLASSES - 1), $urandom_range(16, 1),
                                                 $urandom_range(KEEP_W, 1)));
      end
    end
  end

  // longest run of a presented beat without TREADY at every port
  bit port_stall_watch = 0;
  longint port_stall_from[MAX_NODES];
  longint port_stall_longest[MAX_NODES];

  task automatic port_stall_start();
    foreach (port_stall_from[p]) begin
      port_stall_from[p] = -1;
      port_stall_longest[p] = 0;
    end
    port_stall_watch = 1;
  endtask

  always @(posedge clk) begin
    if (port_stall_watch && !env.in_reset) begin
      for (int p = 0; p < NODES; p++) begin
        if (!s_axis_tvalid[p] || s_axis_tready[p]) begin
          port_stall_from[p] = -1;
          continue;
        end
        if (port_stall_from[p] < 0) port_stall_from[p] = env.now;
        if (env.now - port_stall_from[p] > port_stall_longest[p]) port_stall_longest[p] = env.now - port_stall_from[p];
        if (env.now - port_stall_from[p] > UNFENCED_HOLD_LIMIT)
          tb_fail($sformatf("port %0d held s_axis_tready low with a beat presented from cycle %0d to %0d", p,
                            port_stall_from[p], env.now));
      end
    end
  end

  // the head of the held packet at its port, and the first interrupt after the clear
  bit waiting_landing_watch = 0;
  int unsigned waiting_landing_seen;
  int unsigned waiting_src;
  int unsigned waiting_dest;
  int unsigned waiting_cls;
  longint waiting_landed_at;
  bit waiting_irq_watch = 0;
  longint waiting_irq_at;

  always @(posedge clk) begin
    int head_src;
    int head_cls;
    int seq;
    int mode;
    if (waiting_irq_watch && irq === 1'b1 && waiting_irq_at < 0) waiting_irq_at = env.now;
`ifdef PHK_UNIT_PROBES
    if (waiting_landing_watch) begin
      while (waiting_landing_seen < phk_landing_count(waiting_dest)) begin
        void'(phk_landing_at(waiting_dest, waiting_landing_seen, head_src, head_cls, seq, mode));
        if (head_src == int'(waiting_src) && head_cls == int'(waiting_cls) && seq == UNFENCED_AHEAD
            && waiting_landed_at < 0)
          waiting_landed_at = env.now;
        waiting_landing_seen++;
      end
    end
`endif
  end

  task automatic wait_port_empty(int unsigned port, string what);
    longint start;
    start = env.now;
    while (env.drivers[port].busy()) begin
      @(posedge clk);
      if (env.now - start > UNFENCED_HOLD_LIMIT)
        tb_fail($sformatf("port %0d did not take %s within %0d cycles", port, what, UNFENCED_HOLD_LIMIT));
    end
  endtask

  // Sink 7 stopped with STALL_LIMIT 0 while port 5 sends 1,100 flits of class 0 to it, and
  // FLOW_RESET (5, 7, 0) without the fence 2,500 cycles after the first frame. The other ports
  // keep up a light load to every port but the stopped one.
  task automatic test_unfenced_stopped_sink();
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned left;
    int unsigned flits;
    int unsigned delivered;
    phk_tb_frame frame;
    phk_tb_frame first;
    phk_tb_frame elsewhere[$];

    if (!$value$plusargs("src=%d", src)) src = 5;
    if (!$value$plusargs("dest=%d", dest)) dest = 7;
    if (!$value$plusargs("cls=%d", cls)) cls = 0;
    if (src >= NODES || dest >= NODES || src == dest || cls >= NUM_CLASSES)
      tb_fail($sformatf("flow %0d -> %0d class %0d cannot be used", src, dest, cls));
    $display("stopped sink: flow %0d -> %0d class %0d reset without the fence", src, dest, cls);

    apb_write(REG_STALL_LIMIT, 0);
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.sinks[dest].mode = SINK_DEAD;
    env.scoreboard.draining[dest] = 0;
    env.model.drain_interval = 1;
    env.model.kind(ERR_PROTOCOL, 0);
    env.model.kind(ERR_EGRESS_DROP, 0);
    background_skip = src;
    background_avoid = dest;
    background_on = 1;
    port_stall_start();

    // full beats, 8 to 24 flits each
    left = UNFENCED_FLITS;
    first = null;
    while (left > 0) begin
      flits = left <= 24 ? left : $urandom_range(left - 8 < 24 ? left - 8 : 24, 8);
      frame = env.generators[src].make_directed(src, dest, cls, flits, KEEP_W);
      env.send(frame);
      if (first == null) first = frame;
      left -= flits;
    end
    wait_accepted(first, "the first frame of the flow");
    wait_cycles(2500);

    env.scoreboard.free_flow_start(src, dest, cls);
    apb_write(REG_FLOW_RESET, unfenced_flow_word(src, dest, cls));
    $display("FLOW_RESET written at cycle %0d, %0d frames of the flow not yet taken", env.now,
             env.drivers[src].pending.size() + (env.drivers[src].current != null));
    wait_cycles(300);

    env.send(env.generators[src].make_directed(src, dest, cls, 40, $urandom_range(KEEP_W, 1)));
    for (int i = 0; i < 5; i++)
      env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
    for (int i = 0; i < 12; i++) begin
      frame = env.generators[src].make_directed(src, unfenced_pick(src, dest), $urandom_range(NUM_CLASSES - 1),
                                                $urandom_range(24, 1), $urandom_range(KEEP_W, 1));
      env.send(frame);
      elsewhere.push_back(frame);
    end
    wait_cycles(60);
    env.sinks[dest].mode = SINK_ALWAYS;
    env.scoreboard.resume(dest, env.now);
    $display("sink of port %0d ready from cycle %0d", dest, env.now);

    wait_port_empty(src, "its queued frames");
    $display("port %0d took its last frame at cycle %0d", src, env.now);
    background_on = 0;
    drain(UNFENCED_HOLD_LIMIT);
    port_stall_watch = 0;

    delivered = 0;
    foreach (elsewhere[i]) if (elsewhere[i].delivered) delivered++;
    $display("frames from port %0d to other ports: %0d of %0d delivered", src, delivered, elsewhere.size());
    $display("reset flow: %0d deliveries matched a frame, %0d matched none", env.scoreboard.free_flow_delivered,
             env.scoreboard.free_flow_unmatched);
    $display("longest wait of a presented beat at port %0d: %0d cycles", src, port_stall_longest[src]);
    report_traffic("unfenced_stopped_sink");
    if (delivered != elsewhere.size())
      tb_fail($sformatf("port %0d delivered %0d of its %0d frames to other ports", src, delivered, elsewhere.size()));
    unfenced_counters(src);
    check_kinds();
  endtask

  // Port 2 sends to port 1 at load 0.7, three frames in four of class 0 and the rest of class 1,
  // every other port at 0.25 to uniform destinations, and FLOW_RESET (2, 1, 0) is written four
  // times without the fence, the later writes taken or refused.
  task automatic test_unfenced_load();
    phk_tb_apb_request reset_write;
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned other_cls;
    longint last_reset;
    int unsigned other_after;
    int unsigned other_delivered;
    phk_tb_frame frame;

    if (!$value$plusargs("src=%d", src)) src = 2;
    if (!$value$plusargs("dest=%d", dest)) dest = 1;
    if (!$value$plusargs("cls=%d", cls)) cls = 0;
    if (src >= NODES || dest >= NODES || src == dest || cls >= NUM_CLASSES)
      tb_fail($sformatf("flow %0d -> %0d class %0d cannot be used", src, dest, cls));
    other_cls = (cls + 1) % NUM_CLASSES;
    $display("load: flow %0d -> %0d class %0d reset without the fence, other class %0d", src, dest, cls, other_cls);

    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_RANDOM;
      env.sinks[p].ready_pct = 50 + $urandom_range(50);
      env.sinks[p].max_low = p == int'(dest) ? 1 : 2;
      if (p == int'(src)) begin
        load_setup(p, 0.7, 1, 40, dest, cls);
        load_other_cls[p] = other_cls;
        load_other_pct[p] = 25;
      end else begin
        load_setup(p, 0.25, 1, 60, -1, -1);
      end
    end
    env.model.drain_interval = 3;
    env.model.kind(ERR_PROTOCOL, 0);
    env.model.kind(ERR_EGRESS_DROP, 0);
    port_stall_start();

    wait_cycles($urandom_range(900, 600));
    env.scoreboard.free_flow_start(src, dest, cls);
    // A write after the first is refused with PSLVERR while the pair has not drained.
    for (int i = 0; i < 4; i++) begin
      reset_write = new(1, REG_FLOW_RESET, unfenced_flow_word(src, dest, cls));
      apb_access(reset_write);
      if (reset_write.slverr && i == 0) tb_fail("the first FLOW_RESET was refused");
      $display("FLOW_RESET written at cycle %0d, %s", env.now, reset_write.slverr ? "refused" : "taken");
      last_reset = env.now;
      if (i < 3) wait_cycles($urandom_range(250, 150));
    end
    wait_cycles(4000);

    // the source empties while the others keep the fabric busy
    load_on[src] = 0;
    wait_port_empty(src, "its queued frames");
    load_stop_all();
    drain(UNFENCED_HOLD_LIMIT);
    port_stall_watch = 0;

    other_after = 0;
    other_delivered = 0;
    foreach (load_made[src][i]) begin
      frame = load_made[src][i];
      if (frame.cls != other_cls || frame.t_first_in <= last_reset) continue;
      other_after++;
      if (frame.delivered) other_delivered++;
    end
    $display("flow %0d -> %0d class %0d: %0d frames accepted after the last reset, %0d delivered", src, dest, other_cls,
             other_after, other_delivered);
    $display("reset flow: %0d deliveries matched a frame, %0d matched none", env.scoreboard.free_flow_delivered,
             env.scoreboard.free_flow_unmatched);
    for (int p = 0; p < env.nodes; p++)
      if (port_stall_longest[p] > 2000)
        $display("longest wait of a presented beat at port %0d: %0d cycles", p, port_stall_longest[p]);
    report_traffic("unfenced_load");
    if (other_after == 0 || other_delivered != other_after)
      tb_fail($sformatf("flow %0d -> %0d class %0d delivered %0d of %0d frames accepted after the last reset", src,
                        dest, other_cls, other_delivered, other_after));
    unfenced_counters(src);
    check_kinds();
  endtask

  // A packet of the flow with number UNFENCED_AHEAD is in the mesh when FLOW_RESET is written
  // without the fence, so it lands after the reset with the epoch of the old numbering and must be
  // retired at its decision with a PROTOCOL report, ahead of the new numbering or not. The new flow
  // sends UNFENCED_AHEAD - 1 packets and stops, so the packet would otherwise wait with its pages.
  // It is of 288 flits, so most of its pages are leased from the pool, and a 288-flit head of
  // another source to the same port needs them.
  task automatic test_unfenced_stale();
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned side_cls;
    int unsigned other_dest;
    int unsigned other_src;
    int unsigned pool_src;
    int unsigned tries;
    int node;
    int send_time;
    int vc;
    int birth;
    int head_src;
    int head_dest;
    int head_cls;
    int seq;
    int len;
    int mode;
    int unsigned delivered;
    bit drained;
    longint start;
    longint sent_at;
    longint written_at;
    longint waited_from;
    longint waited;
    logic [31:0] discards_before;
    logic [31:0] discards_after;
    logic [31:0] log0;
    phk_tb_apb_request reset_write;
    phk_tb_frame frame;
    phk_tb_frame held;
    phk_tb_frame pooled;
    phk_tb_frame late[$];
    phk_tb_frame ticks[$];

`ifndef PHK_UNIT_PROBES
    tb_fail("this bench is built without the landing probe");
`endif
    if (!$value$plusargs("src=%d", src)) src = 0;
    if (!$value$plusargs("dest=%d", dest)) dest = far_node(src);
    if (!$value$plusargs("cls=%d", cls)) cls = 0;
    if (src >= NODES || dest >= NODES || src == dest || cls >= NUM_CLASSES)
      tb_fail($sformatf("flow %0d -> %0d class %0d cannot be used", src, dest, cls));
    side_cls = (cls + 1) % NUM_CLASSES;
    other_dest = unfenced_pick(src, dest);
    other_src = unfenced_pick(src, dest);
    pool_src = unfenced_pick(src, dest, other_src);
    $display("stale packet: flow %0d -> %0d class %0d, side flows %0d -> %0d, %0d -> %0d and %0d -> %0d",
             src, dest, cls, src, dest, src, other_dest, other_src, dest);
    $display("pool head from port %0d", pool_src);

    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    env.model.kind(ERR_PROTOCOL, 1);
    waiting_src = src;
    waiting_dest = dest;
    waiting_cls = cls;

    // FLOW_RESET is written as soon as the head numbered UNFENCED_AHEAD is sent, and the packet must
    // still be in the mesh when it takes effect. A packet that lands first is delivered and
    // DRAINED returns to 1, and the attempt is made again on the new numbering.
    for (tries = 1; tries <= UNFENCED_TRIES; tries++) begin
      for (int i = 0; i < UNFENCED_AHEAD; i++) begin
        frame = env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), KEEP_W);
        env.send(frame);
        space_wait_delivered(frame);
      end
      space_wait_drained(src, dest);

      // PROTOCOL alone raises irq from here
      clear_errors();
      env.model.kind(ERR_PROTOCOL, 1);
      apb_write(REG_IRQ_MASK, 32'(1) << ERR_PROTOCOL);
      read_counter(dest, CNT_TX_DISCARDS, discards_before);
      waiting_irq_at = -1;
      waiting_irq_watch = 1;

`ifdef PHK_UNIT_PROBES
      phk_landing_clear();
`endif
      waiting_landing_seen = 0;
      waiting_landed_at = -1;
      waiting_landing_watch = 1;
      phk_admit_head_clear();
      held = env.generators[src].make_directed(src, dest, cls, MAX_FLITS, KEEP_W);
      env.send(held);
      reset_write = null;
      start = env.now;
      while (reset_write == null) begin
        @(posedge clk);
        while (phk_admit_head_next(node, send_time, vc, birth, head_src, head_dest, head_cls, seq, len,
                                   mode) != 0) begin
          if (node != int'(src) || head_dest != int'(dest) || head_cls != int'(cls) || seq != UNFENCED_AHEAD) continue;
          env.scoreboard.free_flow_start(src, dest, cls);
          reset_write = new(1, REG_FLOW_RESET, unfenced_flow_word(src, dest, cls));
          env.apb.pending.push_back(reset_write);
          sent_at = env.now;
        end
        if (reset_write == null && env.now - start > SPACE_LIMIT)
          tb_fail($sformatf("the head numbered %0d of %s was not sent within %0d cycles", UNFENCED_AHEAD,
                            held.describe(), SPACE_LIMIT));
      end
      do @(posedge clk); while (!reset_write.done);
      if (reset_write.slverr) tb_fail("FLOW_RESET answered with PSLVERR");
      written_at = reset_write.t_end;
      wait_cycles(UNFENCED_SETTLE);
      $display("attempt %0d: head sent at cycle %0d, FLOW_RESET access ended at %0d, head landed at %0d",
               tries, sent_at, written_at, waiting_landed_at);
      if (waiting_landed_at < 0)
        tb_fail($sformatf("%s was sent and never landed at port %0d", held.describe(), dest));
      if (waiting_landed_at > written_at + 8) break;
      waiting_irq_watch = 0;
      env.scoreboard.free_flow_start(src, dest, cls);
    end
    if (tries > UNFENCED_TRIES)
      tb_fail($sformatf("in %0d attempts the packet always reached port %0d before the reset", UNFENCED_TRIES, dest));
    waited_from = waiting_landed_at;
    waiting_landing_watch = 0;
    if (waiting_irq_at < 0) begin
      read_drained(src, dest, drained);
      read_counter(dest, CNT_TX_DISCARDS, discards_after);
      tb_fail($sformatf("%s landed at cycle %0d after the reset and raised no PROTOCOL by cycle %0d (TX_DISCARDS of %0d %0d -> %0d, %s)",
                        held.describe(), waited_from, env.now, dest, discards_before, discards_after,
                        drained ? "DRAINED 1" : "DRAINED 0"));
    end
    waiting_irq_watch = 0;
    waited = waiting_irq_at - waited_from;
    $display("held packet landed at cycle %0d, PROTOCOL raised at cycle %0d, %0d cycles later", waited_from,
             waiting_irq_at, waited);
    if (waited > UNFENCED_STALE_LIMIT)
      tb_fail($sformatf("the held packet was retired %0d cycles after it landed, later than %0d", waited,
                        UNFENCED_STALE_LIMIT));
    apb_read(REG_ERR_LOG0, log0);
    $display("ERR_LOG0 %08h", log0);
    if (!log0[31] || log0[28:24] != ERR_PROTOCOL || log0[21:16] != 6'(dest) || log0[15:8] != 8'(src)
        || log0[7:4] != 4'(cls))
      tb_fail($sformatf("ERR_LOG0 reads %08h, expected PROTOCOL at node %0d for source %0d class %0d", log0, dest, src,
                        cls));
    read_counter(dest, CNT_TX_DISCARDS, discards_after);
    if (discards_after - discards_before != 1)
      tb_fail($sformatf("TX_DISCARDS of node %0d went from %0d to %0d, expected one retired packet", dest,
                        discards_before, discards_after));
    space_wait_drained(src, dest);
    $display("DRAINED bit %0d of node %0d reads 1 again at cycle %0d", dest, src, env.now);

    // the new flow stops short of the held number, and every packet of it is delivered in order
    for (int i = 0; i < UNFENCED_AHEAD - 1; i++) begin
      late.push_back(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), KEEP_W));
      env.send(late[i]);
    end
    foreach (late[i]) space_wait_delivered(late[i]);
    delivered = 0;
    foreach (late[i]) if (late[i].delivered) delivered++;
    $display("new packets of the flow: %0d of %0d delivered", delivered, late.size());
    if (delivered != late.size()) tb_fail("a packet of the new numbering was not delivered");

    // a 288-flit head of another source and the side flows go on
    pooled = env.generators[pool_src].make_directed(pool_src, dest, side_cls, MAX_FLITS, KEEP_W);
    env.send(pooled);
    for (int tick = 0; tick < UNFENCED_TICKS; tick++) begin
      ticks.push_back(env.generators[other_src].make_directed(other_src, dest, $urandom_range(NUM_CLASSES - 1),
                                                              $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
      ticks.push_back(env.generators[src].make_directed(src, other_dest, $urandom_range(NUM_CLASSES - 1),
                                                        $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
      ticks.push_back(env.generators[src].make_directed(src, dest, side_cls, $urandom_range(8, 1),
                                                        $urandom_range(KEEP_W, 1)));
      foreach (ticks[i]) if (ticks[i].t_first_in < 0) env.send(ticks[i]);
      wait_cycles(UNFENCED_TICK);
      foreach (ticks[i])
        if (!ticks[i].resolved || !ticks[i].delivered)
          tb_fail($sformatf("%s not delivered within %0d cycles after the reset", ticks[i].describe(), UNFENCED_TICK));
      ticks.delete();
    end
    space_wait_delivered(pooled);
    $display("pool head from port %0d delivered at cycle %0d", pool_src, pooled.t_first_out);
    drain(20000);
    report_traffic("unfenced_stale");
    unfenced_counters(src);
    check_kinds();
  endtask
