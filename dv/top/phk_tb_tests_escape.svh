  // escape VCs beside a stopped sink

  localparam int unsigned ESCAPE_STOPPED_FRAMES = 140;
  localparam int unsigned ESCAPE_FIRST_AT = 400;
  localparam int unsigned ESCAPE_LAST_BY = 3600;
  localparam int unsigned ESCAPE_DELAY_LIMIT = 200;

  // Sink 3 holds TREADY low from the start. Port 0 sends one-flit class 1 frames to port 3 at
  // line rate. Each costs 2 pages, and port 0 holds at most its share and the whole pool at
  // port 3, 86 pages, so it sends 43 of them and up to 5 more that the output stage reads ahead
  // and acknowledges, then waits at admission until port 3 enters discard, about STALL_LIMIT
  // cycles after its first beat. Port 1 sends pairs of one-flit class 1 frames to port 2 at the
  // given spacing. The second of a pair finds the first outstanding and goes ordered on the
  // class 1 escape VCs of routers 1 and 2, which the packets from 0 to 3 also take, and every
  // frame of port 1 must arrive long before port 3 enters discard, because every packet to
  // port 3 enters the mesh only into space held at its store.
  task automatic test_escape_stall_open();
    int unsigned spacing;
    int unsigned count;
    int unsigned stopped;
    int unsigned source;
    int unsigned through;
    longint begin_at;
    longint start;
    longint stop_at;
    longint delay;
    longint worst;
    longint discard_at;
    longint sent;
    longint sent_at[$];
    logic [31:0] held[4];
    logic [31:0] pairs[4];
    logic [31:0] start_modes[4];
    logic [31:0] pairs_start[4];
    phk_tb_frame held_frames[$];
    phk_tb_frame frames[$];

    if (!$value$plusargs("spacing=%d", spacing)) spacing = 64;
    stopped = 3;
    source = 1;
    through = 2;
    count = (ESCAPE_LAST_BY - ESCAPE_FIRST_AT) / spacing + 1;
    apb_write(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET));
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    env.model.discard_seen = 1;
    env.model.kind(ERR_STALL, 1);
    env.model.kind(ERR_ERROR_DELIVERY, 0);
    env.model.kind(ERR_EGRESS_DROP, 0);
    read_modes(0, start_modes);
    read_modes(source, pairs_start);
    env.start_dead(stopped);
    env.scoreboard.free_dest[stopped] = 1;

    // the frames behind the stopped sink
    begin_at = env.now;
    for (int i = 0; i < int'(ESCAPE_STOPPED_FRAMES); i++) begin
      held_frames.push_back(env.generators[0].make_directed(0, stopped, 1, 1, KEEP_W));
      env.send(held_frames[i]);
    end

    // the pairs to the draining port
    for (int i = 0; i < int'(count); i++) begin
      while (env.now - begin_at < ESCAPE_FIRST_AT + i * spacing) @(posedge clk);
      for (int k = 0; k < 2; k++) begin
        frames.push_back(env.generators[source].make_directed(source, through, 1, 1, KEEP_W));
        sent_at.push_back(env.now);
        env.send(frames[$]);
      end
    end
    while (!frames[$].resolved) begin
      @(posedge clk);
      if (env.model.stall_events != 0) break;
    end
    stop_at = env.now;
    read_modes(0, held);
    read_modes(source, pairs);

    worst = 0;
    foreach (frames[i]) begin
      if (!frames[i].resolved) continue;
      delay = frames[i].t_first_out - sent_at[i];
      if (delay > worst) worst = delay;
    end
    sent = longint'(held[0] - start_modes[0]) + (held[1] - start_modes[1]);
    $display("%0d frames from %0d to %0d in pairs %0d cycles apart, worst delay %0d cycles, by cycle %0d %s",
             2 * count, source, through, spacing, worst, stop_at - begin_at,
             env.model.stall_events == 0 ? "all delivered" : "with the stopped port in discard");
    $display("node 0 sent %0d packets to port %0d (%0d open, %0d ordered) with %0d requests and %0d waits", sent,
             stopped, held[0] - start_modes[0], held[1] - start_modes[1], held[2] - start_modes[2], held[3] - start_modes[3]);
    foreach (frames[i]) begin
      if (!frames[i].resolved || !frames[i].delivered)
        tb_fail($sformatf("%s not delivered by cycle %0d, when port %0d entered discard", frames[i].describe(),
                          stop_at - begin_at, stopped));
      delay = frames[i].t_first_out - sent_at[i];
      if (delay > ESCAPE_DELAY_LIMIT)
        tb_fail($sformatf("%s delivered %0d cycles after it was sent, limit %0d", frames[i].describe(), delay,
                          ESCAPE_DELAY_LIMIT));
    end
    if (pairs[0] - pairs_start[0] != count || pairs[1] - pairs_start[1] != count)
      tb_fail($sformatf("node %0d sent %0d open and %0d ordered, expected %0d of each", source,
                        pairs[0] - pairs_start[0], pairs[1] - pairs_start[1], count));
    if (env.model.stall_events == 0 && (sent < 43 || sent > 48 || held[3] == start_modes[3]))
      tb_fail($sformatf("node 0 sent %0d packets of 2 pages to the stopped port with %0d waits, expected 43 to 48 and a wait",
                        sent, held[3] - start_modes[3]));

    // port 3 enters discard and drains again
    start = env.now;
    while (env.model.stall_events == 0) begin
      @(posedge clk);
      if (env.now - start > 2 * STALL_LIMIT_RESET) tb_fail($sformatf("port %0d never entered discard", stopped));
    end
    discard_at = env.now;
    wait_cycles(500);
    env.sinks[stopped].mode = SINK_ALWAYS;
    start = env.now;
    while (!env.scoreboard.dead_rule_seen) begin
      @(posedge clk);
      if (env.now - start > 5000) tb_fail("the held frame never ended after TREADY returned");
    end
    wait_cycles(200);
    env.scoreboard.free_dest[stopped] = 0;
    env.scoreboard.draining[stopped] = 1;
    env.dead_port = -1;
    wait_traffic();
    drain();
    $display("port %0d entered discard at cycle %0d", stopped, discard_at - begin_at);
    report_traffic("escape_stall_open");
    check_counters();
    check_kinds();
    read_counter_check_stall(stopped);
  endtask
