  // a flow sent round a stalled local escape vc

  localparam int unsigned ESCAPE_STOPPED_FRAMES = 140;
  localparam int unsigned ESCAPE_FIRST_AT = 400;
  localparam int unsigned ESCAPE_LAST_BY = 3600;
  localparam int unsigned ESCAPE_DELAY_LIMIT = 200;

  // Sink 3 holds TREADY low from the start. Port 0 sends one-flit class 1 frames to port 3 at
  // line rate until they fill the store of port 3 and the escape VCs of their path back into
  // router 0, then one-flit class 1 frames to port 1 at the given spacing. Every frame to port 1
  // has nothing outstanding when it is decided, so it must go open round the stall and arrive
  // long before port 3 enters discard, about STALL_LIMIT cycles after its first beat.
  task automatic test_escape_stall_open();
    int unsigned spacing;
    int unsigned count;
    int unsigned stopped;
    int unsigned through;
    longint begin_at;
    longint start;
    longint stop_at;
    longint delay;
    longint worst;
    longint discard_at;
    longint sent_at[$];
    phk_tb_frame held[$];
    phk_tb_frame frames[$];

    if (!$value$plusargs("spacing=%d", spacing)) spacing = 64;
    stopped = 3;
    through = 1;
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
    env.start_dead(stopped);
    env.scoreboard.free_dest[stopped] = 1;

    // the frames behind the stopped sink
    begin_at = env.now;
    for (int i = 0; i < int'(ESCAPE_STOPPED_FRAMES); i++) begin
      held.push_back(env.generators[0].make_directed(0, stopped, 1, 1, KEEP_W));
      env.send(held[i]);
    end

    // the frames to the draining port
    for (int i = 0; i < int'(count); i++) begin
      while (env.now - begin_at < ESCAPE_FIRST_AT + i * spacing) @(posedge clk);
      if (i == 0 && held[held.size() - 1].t_first_in < 0)
        tb_fail($sformatf("port 0 had not taken its %0d frames to port %0d by cycle %0d", ESCAPE_STOPPED_FRAMES,
                          stopped, ESCAPE_FIRST_AT));
      frames.push_back(env.generators[0].make_directed(0, through, 1, 1, KEEP_W));
      sent_at.push_back(env.now);
      env.send(frames[i]);
    end
    while (!frames[count - 1].resolved) begin
      @(posedge clk);
      if (env.model.stall_events != 0) break;
    end
    stop_at = env.now;

    worst = 0;
    foreach (frames[i]) begin
      if (!frames[i].resolved) continue;
      delay = frames[i].t_first_out - sent_at[i];
      if (delay > worst) worst = delay;
    end
    if (env.model.stall_events == 0)
      $display("%0d frames from 0 to %0d, %0d cycles apart, worst delay %0d cycles, all delivered by cycle %0d",
               count, through, spacing, worst, stop_at - begin_at);
    else
      $display("%0d frames from 0 to %0d, %0d cycles apart, worst delay %0d cycles, port %0d in discard from cycle %0d",
               count, through, spacing, worst, stopped, stop_at - begin_at);
    foreach (frames[i]) begin
      if (!frames[i].resolved || !frames[i].delivered)
        tb_fail($sformatf("%s not delivered by cycle %0d, when port %0d entered discard", frames[i].describe(),
                          stop_at - begin_at, stopped));
      delay = frames[i].t_first_out - sent_at[i];
      if (delay > ESCAPE_DELAY_LIMIT)
        tb_fail($sformatf("%s delivered %0d cycles after it was sent, limit %0d", frames[i].describe(), delay,
                          ESCAPE_DELAY_LIMIT));
    end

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
