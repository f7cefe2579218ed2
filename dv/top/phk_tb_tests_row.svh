  // a stopped sink in one mesh row

  localparam int unsigned ROW_STOP_AT = 2500;
  localparam int unsigned ROW_WARMUP = 500;
  localparam int unsigned ROW_STALL_LIMIT = 4096;

  // Largest gap between deliveries in [from, to), counting from the window's start and to its
  // end, so a window without a delivery gives its whole length.
  function automatic longint row_gap(const ref longint times[$], input longint from, input longint to);
    longint previous;
    longint gap;
    previous = from;
    gap = 0;
    foreach (times[i]) begin
      if (times[i] < from || times[i] >= to) continue;
      if (times[i] - previous > gap) gap = times[i] - previous;
      previous = times[i];
    end
    if (to - previous > gap) gap = to - previous;
    return gap;
  endfunction

  function automatic real row_rate(const ref longint times[$], const ref int unsigned flits[$], input longint from,
                                   input longint to);
    longint total;
    total = 0;
    foreach (times[i]) if (times[i] >= from && times[i] < to) total += flits[i];
    return real'(total) / real'(to - from);
  endfunction

  // Ports A, B, C and D at x = 0 to 3 of one row. A sends 20-flit class 1 frames back to back
  // to D, and B sends class 1 frames of 1 to 8 flits at load 0.5 to C. After 2,500 cycles the
  // sink of D holds TREADY low until D enters discard. Frames from B to C must keep their
  // gaps and rate through the stall. B presents a frame at most every 16 cycles, and before
  // the stall each head can also wait on the link from B to C behind A's packets of 20 flits,
  // so the largest gap during the stall may exceed the one before by two such packets, and
  // the rate may fall by a tenth for the frame lengths drawn in each window.
  task automatic test_stopped_sink_row();
    int unsigned row;
    int unsigned port_a;
    int unsigned port_b;
    int unsigned port_c;
    int unsigned port_d;
    longint start;
    longint stop_at;
    longint discard_at;
    longint gap_before;
    longint gap_during;
    real rate_before;
    real rate_during;
    longint times[$];
    int unsigned flits[$];
    phk_tb_observed seen;

    if (!$value$plusargs("row=%d", row)) row = $urandom_range(MESH_Y - 1);
    port_a = row * MESH_X;
    port_b = port_a + 1;
    port_c = port_a + 2;
    port_d = port_a + 3;
    $display("row %0d: A %0d sends to D %0d, B %0d sends to C %0d", row, port_a, port_d, port_b, port_c);
    apb_write(REG_STALL_LIMIT, ROW_STALL_LIMIT);
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    env.monitors[port_c].keep_log = 1;
    env.monitors[port_c].log.delete();
    env.generators[port_a].fast = 1;
    env.generators[port_a].hot_dest = port_d;
    env.generators[port_a].fixed_class = 1;
    env.generators[port_a].min_flits = 20;
    env.generators[port_a].max_flits = 20;
    env.generators[port_a].full_beats = 1;
    env.auto_frames[port_a] = 1000000;
    load_setup(port_b, 0.5, 1, 8, port_c, 1);
    start = env.now;

    // D stops, and stays stopped until it enters discard
    wait_cycles(ROW_STOP_AT);
    stop_at = env.now;
    env.model.discard_seen = 1;
    env.model.kind(ERR_STALL, 1);
    env.model.kind(ERR_ERROR_DELIVERY, 0);
    env.model.kind(ERR_EGRESS_DROP, 0);
    env.start_dead(port_d);
    env.scoreboard.release_port(port_d);
    env.scoreboard.free_dest[port_d] = 1;
    while (env.model.stall_events == 0) begin
      @(posedge clk);
      if (env.now - stop_at > 2 * ROW_STALL_LIMIT) tb_fail($sformatf("port %0d never entered discard", port_d));
    end
    discard_at = env.now;
    $display("sink %0d stopped at cycle %0d, discard from cycle %0d", port_d, stop_at, discard_at);
    wait_cycles(1000);

    // D drains again
    env.sinks[port_d].mode = SINK_ALWAYS;
    start = env.now;
    while (!env.scoreboard.dead_rule_seen) begin
      @(posedge clk);
      if (env.now - start > 5000) tb_fail("the held frame never ended after TREADY returned");
    end
    wait_cycles(200);
    env.scoreboard.free_dest[port_d] = 0;
    env.scoreboard.draining[port_d] = 1;
    env.dead_port = -1;
    env.auto_frames[port_a] = 0;
    load_stop_all();
    wait_traffic();
    drain();

    foreach (env.monitors[port_c].log[i]) begin
      seen = env.monitors[port_c].log[i];
      if (seen.src() != port_b) continue;
      times.push_back(seen.t_last);
      flits.push_back(seen.data.size());
    end
    gap_before = row_gap(times, stop_at - (ROW_STOP_AT - ROW_WARMUP), stop_at);
    rate_before = row_rate(times, flits, stop_at - (ROW_STOP_AT - ROW_WARMUP), stop_at);
    gap_during = row_gap(times, stop_at, discard_at);
    rate_during = row_rate(times, flits, stop_at, discard_at);
    $display("frames from %0d at %0d: before the stall largest gap %0d cycles, %.3f flit/cycle; during it %0d cycles, %.3f flit/cycle",
             port_b, port_c, gap_before, rate_before, gap_during, rate_during);
    report_traffic("stopped sink in a row");
    check_counters();
    check_kinds();
    read_counter_check_stall(port_d);
    if (gap_during > gap_before + 40 || rate_during < 0.9 * rate_before)
      tb_fail($sformatf("frames from %0d to %0d while sink %0d stopped: largest gap %0d cycles against %0d before, %.3f flit/cycle against %.3f",
                        port_b, port_c, port_d, gap_during, gap_before, rate_during, rate_before));
  endtask

  // a sink stopped for good with the stall limit off

  localparam int unsigned UNLIMITED_FRAMES = 14;
  localparam int unsigned UNLIMITED_LATE_AT = 2500;
  localparam int unsigned UNLIMITED_RUN = 50000;
  localparam int unsigned UNLIMITED_MARGIN = 300;
  localparam int unsigned UNLIMITED_HOLD = 6000;

  // STALL_LIMIT is 0, so the sink of port 0, which holds TREADY low throughout, never puts
  // its port into discard. Ports 1, 4 and 5 each send 14 class 1 frames of 20 to 60 flits to
  // port 0, and at cycle 2,500 port 15 sends a 30-flit class 1 frame and a 3-flit class 2
  // frame to it. From then on, every 150 to 250 cycles, a frame of 1 to 12 flits goes from a
  // random port among 2, 3 and 6 to 13 to a random port other than 0, in a random class.
  //
  // Frames between ports other than 0 must be delivered as in an idle fabric. The last beat of
  // a frame of n flits over H hops must be taken within 3H + 8 + (n - 1) + 300 cycles of the
  // frame being handed to its driver: the zero-load head latency, the rest of the frame at one
  // beat per cycle, and a margin of twice the shortest spacing, which covers a frame that
  // waits behind the whole of the one before it. Order and single delivery are checked by the
  // scoreboard, and frames to port 0 are free.
  task automatic test_stopped_sink_unlimited();
    int unsigned stopped;
    int unsigned late_source;
    int unsigned senders[$];
    int unsigned through[$];
    int unsigned src;
    int unsigned dest;
    longint begin_at;
    longint next_at;
    longint first_late;
    longint delay;
    longint worst;
    longint closest;
    int unsigned held_at_sources;
    int unsigned open_count;
    logic [31:0] value;
    longint modes[4];
    phk_tb_frame frame;
    phk_tb_frame frames[$];
    longint sent_at[$];
    longint limits[$];
    longint done_at[$];
    bit late[$];
    string report;

    stopped = 0;
    late_source = 15;
    senders = '{1, 4, 5};
    through = '{2, 3, 6, 7, 8, 9, 10, 11, 12, 13};
    apb_write(REG_STALL_LIMIT, 0);
    apb_write(REG_FAIR, 32'h0040_0004);
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    env.sinks[stopped].mode = SINK_DEAD;
    env.scoreboard.draining[stopped] = 0;
    env.scoreboard.free_dest[stopped] = 1;

    // the frames held behind port 0
    begin_at = env.now;
    foreach (senders[s])
      for (int i = 0; i < int'(UNLIMITED_FRAMES); i++)
        env.send(env.generators[senders[s]].make_directed(senders[s], stopped, 1, $urandom_range(60, 20),
                                                          $urandom_range(KEEP_W, 1)));
    while (env.now - begin_at < UNLIMITED_LATE_AT) @(posedge clk);
    env.send(env.generators[late_source].make_directed(late_source, stopped, 1, 30, $urandom_range(KEEP_W, 1)));
    env.send(env.generators[late_source].make_directed(late_source, stopped, 2, 3, $urandom_range(KEEP_W, 1)));

    // The run goes on for 6,000 cycles after the first late frame, to show whether it is held
    // or only slow. That ends it ahead of the progress watchdog, whose bound is more than
    // 6,700 cycles even for a one-flit class 0 frame to its own port.
    next_at = env.now + $urandom_range(250, 150);
    first_late = -1;
    forever begin
      @(posedge clk);
      if (env.now >= next_at && env.now - begin_at < UNLIMITED_RUN) begin
        src = through[$urandom_range(through.size() - 1)];
        dest = $urandom_range(NODES - 1, 1);
        frame = env.generators[src].make_directed(src, dest, $urandom_range(NUM_CLASSES - 1), $urandom_range(12, 1),
                                                  $urandom_range(KEEP_W, 1));
        env.send(frame);
        frames.push_back(frame);
        sent_at.push_back(env.now);
        limits.push_back(3 * env.model.hops(src, dest) + 8 + frame.flits - 1 + UNLIMITED_MARGIN);
        done_at.push_back(-1);
        late.push_back(0);
        next_at = env.now + $urandom_range(250, 150);
      end

      open_count = 0;
      foreach (frames[i]) begin
        if (done_at[i] >= 0) continue;
        if (frames[i].resolved) begin
          if (!frames[i].delivered) tb_fail($sformatf("%s was not delivered", frames[i].describe()));
          done_at[i] = env.now;
          if (late[i])
            $display("cycle %0d: %s delivered %0d cycles after it was handed to the driver", env.now,
                     frames[i].describe(), env.now - sent_at[i]);
          continue;
        end
        open_count++;
        if (!late[i] && env.now - sent_at[i] > limits[i]) begin
          late[i] = 1;
          if (first_late < 0) first_late = env.now;
          $display("cycle %0d: %s, handed to the driver at cycle %0d, not delivered within %0d cycles", env.now,
                   frames[i].describe(), sent_at[i], limits[i]);
        end
      end
      if (first_late >= 0 && (env.now - first_late >= UNLIMITED_HOLD || open_count == 0)) break;
      if (env.now - begin_at >= UNLIMITED_RUN && open_count == 0) break;
    end

    held_at_sources = 0;
    foreach (senders[s]) held_at_sources += env.drivers[senders[s]].pending.size();
    held_at_sources += env.drivers[late_source].pending.size();
    $display("%0d frames between other ports, %0d frames to port %0d still waiting at their sources",
             frames.size(), held_at_sources, stopped);

    worst = 0;
    closest = UNLIMITED_RUN;
    report = "";
    foreach (frames[i]) begin
      if (late[i]) begin
        if (report != "") report = {report, "; "};
        if (done_at[i] >= 0)
          report = {report, $sformatf("%s handed over at cycle %0d delivered after %0d cycles", frames[i].describe(),
                                      sent_at[i], done_at[i] - sent_at[i])};
        else
          report = {report, $sformatf("%s handed over at cycle %0d still not delivered after %0d cycles",
                                      frames[i].describe(), sent_at[i], env.now - sent_at[i])};
        continue;
      end
      delay = done_at[i] - sent_at[i];
      if (delay > worst) worst = delay;
      if (limits[i] - delay < closest) closest = limits[i] - delay;
    end
    $display("worst delay %0d cycles, closest %0d cycles inside its limit", worst, closest);
    foreach (frames[i]) begin
      if (!late[i]) continue;
      for (int j = i - 1; j >= 0; j--) begin
        if (frames[j].src != frames[i].src || frames[j].dest != frames[i].dest || frames[j].cls != frames[i].cls)
          continue;
        $display("frame %0d from %0d: the frame before it in its flow was handed over at cycle %0d and delivered at cycle %0d",
                 frames[i].id, frames[i].src, sent_at[j], done_at[j]);
        break;
      end
      lone_modes(frames[i].src, modes);
      $display("node %0d sent %0d packets open and %0d ordered, %0d space requests, and %0d waited at admission",
               frames[i].src, modes[1], modes[3], modes[2], modes[0]);
    end
    if (report != "")
      tb_fail($sformatf("frames between ports other than %0d late while sink %0d is stopped with STALL_LIMIT 0: %s",
                        stopped, stopped, report));

    read_counter(stopped, CNT_STALL_EVENTS, value);
    if (value != 0) tb_fail($sformatf("port %0d counted %0d stall events with STALL_LIMIT 0", stopped, value));
    report_traffic("stopped sink without a stall limit");
    check_kinds();
  endtask
