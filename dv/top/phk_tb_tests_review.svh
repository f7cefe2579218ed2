  // space messages on the acknowledgement links

  // The tile is a compiled library, so its grant unit and admission state cannot be read here.
  // Every message is taken instead on the first fabric link it crosses, which is the one out of
  // its origin tile, and leases are kept from the GRANTs and RETURNs seen there. Messages between
  // the two endpoints of one node never reach a link and are not seen.
  bit review_tap_on;
  longint review_sent[MAX_NODES][SPACE_RECALL+1];
  longint review_got[MAX_NODES][SPACE_RECALL+1];
  int review_lease[MAX_NODES][MAX_NODES];
  bit review_reset_on_recall;
  int review_reset_origin;
  longint review_reset_at;

  function automatic int review_neighbour(int unsigned node, int unsigned direction);
    int unsigned x = node % MESH_X;
    int unsigned y = node / MESH_X;
    case (direction)
      0: return x + 1 < MESH_X ? int'(node) + 1 : -1;
      1: return x > 0 ? int'(node) - 1 : -1;
      2: return y + 1 < MESH_Y ? int'(node + MESH_X) : -1;
      default: return y > 0 ? int'(node - MESH_X) : -1;
    endcase
  endfunction

  function automatic void review_tap_clear();
    foreach (review_sent[n, k]) begin
      review_sent[n][k] = 0;
      review_got[n][k] = 0;
    end
    foreach (review_lease[d, s]) review_lease[d][s] = 0;
  endfunction

  function automatic int review_leased(int unsigned dest);
    int total = 0;
    for (int s = 0; s < NODES; s++) total += review_lease[dest][s];
    return total;
  endfunction

  function automatic void review_take(space_msg_t msg);
    int unsigned origin = msg.origin;
    int unsigned dest = msg.dest;
    if (msg.kind > SPACE_RECALL) tb_fail($sformatf("message of kind %0d from node %0d", msg.kind, origin));
    review_sent[origin][msg.kind]++;
    review_got[dest][msg.kind]++;
    case (msg.kind)
      SPACE_GRANT: begin
        if (review_leased(origin) + int'(msg.pages) > int'(SPACE_POOL))
          tb_fail($sformatf("node %0d granted %0d pages to node %0d with %0d of its pool leased", origin, msg.pages,
                            dest, review_leased(origin)));
        review_lease[origin][dest] += msg.pages;
      end
      SPACE_RETURN: begin
        if (int'(msg.pages) > review_lease[dest][origin])
          tb_fail($sformatf("node %0d returned %0d pages to node %0d holding a lease of %0d", origin, msg.pages, dest,
                            review_lease[dest][origin]));
        review_lease[dest][origin] -= msg.pages;
      end
      SPACE_RECALL: begin
        if (review_reset_on_recall && int'(origin) == review_reset_origin) begin
          env.request_reset(1);
          review_reset_on_recall = 0;
          review_reset_at = env.now;
        end
      end
      default: ;
    endcase
  endfunction

  // leases are all returned by rst_n and messages in flight are lost with it
  always @(posedge clk) begin
    if (review_tap_on) begin
      if (!rst_n) begin
        foreach (review_lease[d, s]) review_lease[d][s] = 0;
      end else begin
        for (int n = 0; n < NODES; n++) begin
          for (int direction = 0; direction < 4; direction++) begin
            int next;
            next = review_neighbour(n, direction);
            if (next >= 0 && dut.ack_valid[n][direction] && dut.ack_ready[next][direction^1]
                && int'(dut.ack_msg[n][direction].origin) == n)
              review_take(dut.ack_msg[n][direction]);
          end
        end
      end
    end
  end

  task automatic review_tap_start();
    review_tap_clear();
    review_reset_on_recall = 0;
    review_tap_on = 1;
  endtask

  function automatic void review_messages_at(int unsigned node, string label);
    $display("%s: node %0d sent %0d ACK, %0d GRANT and %0d RECALL, and received %0d REQUEST and %0d RETURN", label,
             node, review_sent[node][SPACE_ACK], review_sent[node][SPACE_GRANT], review_sent[node][SPACE_RECALL],
             review_got[node][SPACE_REQUEST], review_got[node][SPACE_RETURN]);
  endfunction

  function automatic void review_ports_ready();
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
  endfunction

  // rate at one port from its first beat to its last, counted from now
  longint review_rate_beats;

  function automatic void review_rate_start(int unsigned port);
    env.monitors[port].first_beat = -1;
    review_rate_beats = env.monitors[port].beats;
  endfunction

  function automatic real review_rate(int unsigned port, output longint flits, output longint cycles);
    flits = env.monitors[port].beats - review_rate_beats;
    cycles = env.monitors[port].last_activity - env.monitors[port].first_beat + 1;
    return env.monitors[port].first_beat < 0 ? 0.0 : real'(flits) / real'(cycles);
  endfunction

  task automatic review_wait_beats(int unsigned port, longint beats, longint stop_after = 5000);
    while (env.monitors[port].beats - review_rate_beats < beats) begin
      @(posedge clk);
      if (env.now - env.last_activity > stop_after)
        tb_fail($sformatf("port %0d stopped after %0d of %0d beats", port, env.monitors[port].beats - review_rate_beats,
                          beats));
    end
  endtask

  // a hot spot of 1-flit frames

  // Every other port sends back-to-back 1-flit class 1 frames to the hot port. Each needs its
  // own acknowledgement, so the hot egress must send about one per cycle beside its GRANTs and
  // RECALLs through one message port.
  task automatic test_hot_spot_short();
    int unsigned hot;
    int unsigned frames_each;
    int unsigned min_permille;
    longint flits;
    longint cycles;
    real rate;

    if (!$value$plusargs("hot=%d", hot)) hot = 0;
    if (!$value$plusargs("frames=%d", frames_each)) frames_each = 2000;
    if (!$value$plusargs("min_permille=%d", min_permille)) min_permille = 950;
    review_ports_ready();
    review_tap_start();
    review_rate_start(hot);

    for (int p = 0; p < env.nodes; p++)
      if (p != int'(hot))
        for (int i = 0; i < int'(frames_each); i++)
          env.send(env.generators[p].make_directed(p, hot, 1, 1, KEEP_W));
    review_wait_beats(hot, longint'(frames_each) * (NODES - 1));
    rate = review_rate(hot, flits, cycles);
    wait_traffic();
    drain(40000);

    $display("hot spot of %0d 1-flit frames from each of %0d ports at port %0d: %0d flits in %0d cycles, %.3f flit/cycle",
             frames_each, NODES - 1, hot, flits, cycles, rate);
    review_messages_at(hot, "hot_spot_short");
    report_traffic("hot_spot_short");
    check_counters();
    check_kinds();
    if (rate * 1000.0 < real'(min_permille))
      tb_fail($sformatf("port %0d delivered %.3f flit/cycle, below %0d/1000", hot, rate, min_permille));
  endtask

  // a hot spot of 288-flit frames

  // Ports 1 to 15 send 20 frames of 288 flits each to port 0. Requests are served in turn, so
  // while a source has a frame presented at its port, no other source may have two frames
  // delivered before it. Frames of one source are delivered in their order, which ties the
  // k-th delivery of a source to the k-th frame it sent.
  task automatic test_hot_spot_long();
    int unsigned hot;
    int unsigned frames_each;
    int unsigned delivered_of[MAX_NODES];
    int unsigned between[MAX_NODES];
    int previous;
    longint flits;
    longint cycles;
    real rate;
    phk_tb_frame sent[MAX_NODES][$];
    phk_tb_observed log[$];
    phk_tb_frame later;

    if (!$value$plusargs("hot=%d", hot)) hot = 0;
    if (!$value$plusargs("frames=%d", frames_each)) frames_each = 20;
    review_ports_ready();
    review_tap_start();
    review_rate_start(hot);
    env.monitors[hot].keep_log = 1;
    env.monitors[hot].log.delete();

    for (int i = 0; i < int'(frames_each); i++)
      for (int p = 0; p < env.nodes; p++)
        if (p != int'(hot)) begin
          sent[p].push_back(env.generators[p].make_directed(p, hot, 1, MAX_FLITS, KEEP_W));
          env.send(sent[p][$]);
        end
    review_wait_beats(hot, longint'(frames_each) * (NODES - 1) * MAX_FLITS);
    rate = review_rate(hot, flits, cycles);
    wait_traffic();
    drain(40000);
    $display("hot spot of %0d 288-flit frames from each of %0d ports at port %0d: %0d flits in %0d cycles, %.3f flit/cycle",
             frames_each, NODES - 1, hot, flits, cycles, rate);
    review_messages_at(hot, "hot_spot_long");

    // turns
    log = env.monitors[hot].log;
    if (log.size() != frames_each * (NODES - 1))
      tb_fail($sformatf("port %0d delivered %0d frames, %0d were sent", hot, log.size(), frames_each * (NODES - 1)));
    foreach (delivered_of[s]) delivered_of[s] = 0;
    foreach (log[j]) begin
      int unsigned source;
      source = log[j].src();
      delivered_of[source]++;
      if (delivered_of[source] == 1) continue;
      later = sent[source][delivered_of[source]-1];
      previous = -1;
      for (int i = j - 1; i >= 0 && previous < 0; i--) if (log[i].src() == source) previous = i;
      foreach (between[s]) between[s] = 0;
      for (int i = previous + 1; i < j; i++) begin
        if (log[i].t_first < later.t_present) continue;
        between[log[i].src()]++;
        if (between[log[i].src()] == 2)
          tb_fail($sformatf("source %0d had two frames delivered (the second at %0d) while %s waited at its port",
                            log[i].src(), log[i].t_first, later.describe()));
      end
    end
    env.monitors[hot].keep_log = 0;
    report_traffic("hot_spot_long");
    check_counters();
    check_kinds();
    if (rate < 0.85) tb_fail($sformatf("port %0d delivered %.3f flit/cycle, below 0.85", hot, rate));
  endtask

  // two sources that each hold the lease the other needs

  task automatic test_crossed_leases();
    int unsigned first;
    int unsigned second;
    int unsigned first_to;
    int unsigned second_to;
    longint recalls_first;
    longint recalls_second;
    longint handed;
    phk_tb_frame frames[$];
    phk_tb_frame long_first;
    phk_tb_frame long_second;

    first = 1;
    second = 2;
    first_to = 10;
    second_to = 9;
    review_ports_ready();
    review_tap_start();

    // leases by streams into slow sinks
    // ready exactly one cycle in two
    for (int k = 0; k < 2; k++) begin
      int unsigned port;
      port = k == 0 ? first_to : second_to;
      env.sinks[port].mode = SINK_RANDOM;
      env.sinks[port].ready_pct = 0;
      env.sinks[port].max_low = 1;
    end
    env.model.drain_interval = env.sinks[first_to].drain_interval();
    for (int i = 0; i < 200; i++) begin
      frames.push_back(env.generators[first].make_directed(first, first_to, 1, 1, KEEP_W));
      env.send(frames[$]);
      frames.push_back(env.generators[second].make_directed(second, second_to, 1, 1, KEEP_W));
      env.send(frames[$]);
    end
    wait_traffic();
    drain(20000);
    space_wait_drained(first, first_to);
    space_wait_drained(second, second_to);
    $display("leases from the messages: node %0d holds %0d at %0d, node %0d holds %0d at %0d", first,
             review_lease[first_to][first], first_to, second, review_lease[second_to][second], second_to);
    if (review_lease[first_to][first] <= 0 || review_lease[second_to][second] <= 0)
      tb_fail("the streams left a source without lease at its sink");

    // crossed 288-flit frames
    recalls_first = review_sent[first_to][SPACE_RECALL];
    recalls_second = review_sent[second_to][SPACE_RECALL];
    long_first = env.generators[first].make_directed(first, second_to, 1, MAX_FLITS, KEEP_W);
    long_second = env.generators[second].make_directed(second, first_to, 1, MAX_FLITS, KEEP_W);
    env.send(long_first);
    env.send(long_second);
    handed = env.now;
    while (!long_first.resolved || !long_second.resolved) begin
      @(posedge clk);
      if (env.now - handed > 2000)
        tb_fail($sformatf("%s and %s not both delivered within 2000 cycles", long_first.describe(),
                          long_second.describe()));
    end
    if (!long_first.delivered || !long_second.delivered) tb_fail("a crossed 288-flit frame was not delivered");
    $display("crossed frames delivered %0d cycles after they were handed over, RECALLs %0d from node %0d and %0d from node %0d",
             env.now - handed, review_sent[second_to][SPACE_RECALL] - recalls_second, second_to,
             review_sent[first_to][SPACE_RECALL] - recalls_first, first_to);
    if (review_sent[second_to][SPACE_RECALL] == recalls_second || review_sent[first_to][SPACE_RECALL] == recalls_first)
      tb_fail("a port granted the crossed frame without sending a RECALL");
    drain(20000);
    report_traffic("crossed_leases");
    check_counters();
    check_kinds();
  endtask

  // reset with a RECALL in flight

  // Ports 1 and 2 send 288-flit frames to port 9, whose pool holds only one such lease, so the
  // second request draws a RECALL. rst_n is taken low for one edge as soon as that RECALL is
  // seen leaving tile 9, the earliest point at which it can be seen from outside the tile.
  // Uniform traffic then follows, and the leases seen afterwards must stay within every pool.
  task automatic test_reset_in_recall();
    int unsigned port;
    longint start;
    int leased;

    port = 9;
    review_ports_ready();
    review_tap_start();
    review_reset_origin = port;
    review_reset_on_recall = 1;
    env.send(env.generators[1].make_directed(1, port, 1, MAX_FLITS, KEEP_W));
    env.send(env.generators[2].make_directed(2, port, 1, MAX_FLITS, KEEP_W));
    start = env.now;
    while (review_reset_on_recall) begin
      @(posedge clk);
      if (env.now - start > 5000) tb_fail($sformatf("port %0d sent no RECALL", port));
    end
    do @(posedge clk); while (!env.in_reset);
    for (int p = 0; p < env.nodes; p++) env.drivers[p].pending.delete();
    wait_reset_done();
    if (env.reset_low_edges != 1)
      tb_fail($sformatf("rst_n was low for %0d edges, expected 1", env.reset_low_edges));
    $display("RECALL of port %0d seen on its link at cycle %0d, rst_n low at the edge of cycle %0d", port,
             review_reset_at, env.reset_rise - 1);

    setup_random(50);
    wait_traffic();
    drain(100000);
    for (int d = 0; d < env.nodes; d++) begin
      leased = review_leased(d);
      for (int s = 0; s < env.nodes; s++)
        if (review_lease[d][s] < 0) tb_fail($sformatf("lease of node %0d at node %0d is %0d", s, d, review_lease[d][s]));
      $display("port %0d: %0d pages leased to other nodes by the messages, pool at most %0d", d, leased,
               int'(SPACE_POOL) - leased);
    end
    report_traffic("reset_in_recall");
    check_counters();
    check_kinds();
  endtask

  // a long flow of 1-flit frames

  // Port 0 sends to the last port. used of the source at the destination is counted from the
  // heads that leave its admission unit and the acknowledgements that reach it, both reported
  // by the admission probe. Acknowledgements of one flow return in order, so each one frees the
  // cost of the oldest head outstanding.
  int unsigned diagonal_costs[$];
  int unsigned diagonal_used;
  int unsigned diagonal_most;
  bit diagonal_on;

  function automatic void diagonal_step(int unsigned src, int unsigned dest);
    int node;
    int send_time;
    int vc;
    int birth;
    int from;
    int to;
    int cls;
    int seq;
    int len;
    int mode;
    while (phk_admit_head_next(node, send_time, vc, birth, from, to, cls, seq, len, mode) != 0) begin
      if (from != int'(src) || to != int'(dest)) continue;
      diagonal_costs.push_back(space_cost(len));
      diagonal_used += space_cost(len);
    end
    while (phk_admit_ack_next(node, send_time, from, cls, mode) != 0) begin
      if (node != int'(src) || from != int'(dest)) continue;
      if (diagonal_costs.size() == 0) tb_fail($sformatf("acknowledgement from %0d at %0d with nothing outstanding", dest, src));
      diagonal_used -= diagonal_costs.pop_front();
    end
    if (diagonal_used > diagonal_most) diagonal_most = diagonal_used;
    if (diagonal_used > SPACE_SHARE + SPACE_POOL)
      tb_fail($sformatf("node %0d uses %0d pages at node %0d, above %0d", src, diagonal_used, dest,
                        SPACE_SHARE + SPACE_POOL));
  endfunction

  task automatic test_diagonal_flow();
    int unsigned src;
    int unsigned dest;
    int unsigned sizes[2];
    int unsigned counts[2];
    longint flits;
    longint cycles;
    real rate;

    src = 0;
    dest = NODES - 1;
    sizes = '{1, 2};
    counts = '{10000, 3000};
    review_ports_ready();
    phk_admit_head_clear();
    phk_admit_ack_keep(1);
    diagonal_costs.delete();
    diagonal_used = 0;

    for (int phase = 0; phase < 2; phase++) begin
      diagonal_most = 0;
      review_rate_start(dest);
      for (int i = 0; i < int'(counts[phase]); i++)
        env.send(env.generators[src].make_directed(src, dest, 1, sizes[phase], KEEP_W));
      while (env.monitors[dest].beats - review_rate_beats < longint'(counts[phase]) * sizes[phase]) begin
        @(posedge clk);
        diagonal_step(src, dest);
        if (env.now - env.last_activity > 5000) tb_fail("flow stopped");
      end
      rate = review_rate(dest, flits, cycles);
      while (!env.quiet()) begin
        @(posedge clk);
        diagonal_step(src, dest);
      end
      wait_cycles(200);
      diagonal_step(src, dest);
      $display("flow %0d -> %0d, %0d-flit frames: %0d flits in %0d cycles, %.3f flit/cycle, used at most %0d pages",
               src, dest, sizes[phase], flits, cycles, rate, diagonal_most);
      if (diagonal_used != 0) tb_fail($sformatf("%0d pages still used after the phase", diagonal_used));
      if (phase == 1 && rate < 0.95)
        tb_fail($sformatf("flow of 2-flit frames ran at %.3f flit/cycle, below 0.95", rate));
    end
    phk_admit_ack_keep(0);
    drain(20000);
    report_traffic("diagonal_flow");
    check_counters();
    check_kinds();
  endtask

  // a stopped sink whose pool is taken by streams that ask ahead

  // STALL_LIMIT is 0 and the sink of port 0 is stopped from the start, while ports 1 and 2
  // stream 1-flit frames to it and then send 1-flit frames to port 3. Both ask ahead until the
  // store of port 0 holds their holdings, after which the chosen request never fits and the
  // next head of each to port 0 waits, so neither may take its first frame to port 3. Port 6
  // sends a 1-flit frame to port 7 every 100 cycles, and each must arrive within 3H + 8 + 100
  // cycles of being handed over. STALL_LIMIT is then written to 4096, port 0 must count its
  // stall within 4,200 cycles, and every frame to port 3 must be delivered once and in order.
  task automatic test_stopped_sink_stream();
    int unsigned stopped;
    int unsigned streams[2];
    int unsigned behind_to;
    int unsigned ticker;
    int unsigned ticker_to;
    longint start;
    longint handed;
    longint written;
    logic [31:0] stalls;
    phk_tb_frame ticks[$];
    longint ticked_at[$];
    phk_tb_frame behind[2][$];

    stopped = 0;
    streams = '{1, 2};
    behind_to = 3;
    ticker = 6;
    ticker_to = 7;
    apb_write(REG_STALL_LIMIT, 0);
    review_ports_ready();
    review_tap_start();
    env.model.discard_seen = 1;
    env.model.kind(ERR_STALL, 1);
    env.model.kind(ERR_ERROR_DELIVERY, 0);
    env.model.kind(ERR_EGRESS_DROP, 0);
    env.start_dead(stopped);
    env.scoreboard.free_dest[stopped] = 1;
    start = env.now;

    // streams and the frames behind them
    foreach (streams[k]) begin
      for (int i = 0; i < 100; i++)
        env.send(env.generators[streams[k]].make_directed(streams[k], stopped, 1, 1, KEEP_W));
      for (int i = 0; i < 20; i++) begin
        behind[k].push_back(env.generators[streams[k]].make_directed(streams[k], behind_to, 1, 1, KEEP_W));
        env.send(behind[k][i]);
      end
    end

    while (env.now - start < POOL_STOP_UNTIL) begin
      if ((env.now - start) % POOL_TICK == 0) begin
        ticks.push_back(env.generators[ticker].make_directed(ticker, ticker_to, 1, 1, KEEP_W));
        ticked_at.push_back(env.now);
        env.send(ticks[$]);
      end
      foreach (ticks[i])
        if (!ticks[i].resolved && env.now - ticked_at[i] > 3 * ticks[i].hops + 8 + POOL_TICK)
          tb_fail($sformatf("%s not delivered within %0d cycles of being handed over", ticks[i].describe(),
                            3 * ticks[i].hops + 8 + POOL_TICK));
      foreach (streams[k])
        if (behind[k][0].t_first_in >= 0)
          tb_fail($sformatf("port %0d took %s while the stopped port held its pool", streams[k], behind[k][0].describe()));
      @(posedge clk);
    end
    $display("%0d frames from %0d to %0d delivered in time, ports %0d and %0d held, leases at port %0d: %0d and %0d",
             ticks.size(), ticker, ticker_to, streams[0], streams[1], stopped, review_lease[stopped][streams[0]],
             review_lease[stopped][streams[1]]);
    review_messages_at(stopped, "stopped_sink_stream");

    // discard lets the streams go on
    apb_write(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET));
    written = env.now;
    do begin
      read_counter(stopped, CNT_STALL_EVENTS, stalls);
      if (env.now - written > STALL_LIMIT_RESET + 104)
        tb_fail($sformatf("port %0d counted no stall %0d cycles after STALL_LIMIT was written", stopped,
                          env.now - written));
    end while (stalls == 0);
    $display("port %0d counted its stall %0d cycles after STALL_LIMIT was written", stopped, env.now - written);
    env.model.stall_events++;
    foreach (streams[k]) foreach (behind[k][i]) space_wait_delivered(behind[k][i]);
    env.sinks[stopped].mode = SINK_ALWAYS;
    handed = env.now;
    while (!env.scoreboard.dead_rule_seen) begin
      @(posedge clk);
      if (env.now - handed > 5000) tb_fail("the held frame never ended after TREADY returned");
    end
    wait_cycles(200);
    env.scoreboard.free_dest[stopped] = 0;
    env.scoreboard.draining[stopped] = 1;
    env.dead_port = -1;
    wait_traffic();
    drain();
    report_traffic("stopped_sink_stream");
    check_counters();
    check_kinds();
    read_counter_check_stall(stopped);
  endtask
