  // hot spot of 288-flit frames against the progress bound

  localparam int unsigned BOUND_HOT = 0;

  function automatic longint bound_flits_from(int unsigned src);
    return env.monitors[BOUND_HOT].flits_from[src];
  endfunction

  // delivered frames of each source over the window, against the mean of the sources
  function automatic void bound_spread(longint flits[MAX_NODES], output real mean, output real low,
                                       output real high);
    mean = 0.0;
    for (int s = 0; s < env.nodes; s++) if (s != BOUND_HOT) mean += real'(flits[s]) / MAX_FLITS;
    mean /= env.nodes - 1;
    if (mean <= 0.0) tb_fail("no frame delivered at the hot port in the window");
    low = 1.0e9;
    high = 0.0;
    for (int s = 0; s < env.nodes; s++) begin
      real share;
      if (s == BOUND_HOT) continue;
      share = real'(flits[s]) / MAX_FLITS / mean;
      if (share < low) low = share;
      if (share > high) high = share;
    end
  endfunction

  // Every other source keeps a 288-flit frame waiting for port 0, one class or the four mixed,
  // and the scoreboard holds each packet to its progress bound.
  task automatic test_bound_hotspot();
    bit mixed;
    string classes;
    int unsigned warmup;
    int unsigned window;
    longint round;
    longint flits[MAX_NODES];
    longint port_flits;
    real mean;
    real low;
    real high;
    phk_tb_scoreboard board;
    phk_tb_frame worst;

    board = env.scoreboard;
    if (!$value$plusargs("mixed=%d", mixed)) mixed = 0;
    round = longint'(env.nodes - 1) * MAX_FLITS;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = round;
    if (!$value$plusargs("window=%d", window)) window = 3 * round;
    classes = mixed ? "four classes" : "class 1";
    $display("hot spot at port %0d, %s, warm-up %0d cycles, window %0d cycles, fair round %0d cycles",
             BOUND_HOT, classes, warmup, window, round);

    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].hot_dest = BOUND_HOT;
      env.generators[p].min_flits = MAX_FLITS;
      env.generators[p].max_flits = MAX_FLITS;
      env.generators[p].full_beats = 1;
      env.generators[p].fast = 1;
      env.generators[p].fixed_class = mixed ? -1 : 1;
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
      env.auto_frames[p] = p == BOUND_HOT ? 0 : 1000;
    end
    env.model.drain_interval = 1;

    wait_cycles(warmup);
    for (int s = 0; s < env.nodes; s++) flits[s] = -bound_flits_from(s);
    wait_cycles(window);
    port_flits = 0;
    for (int s = 0; s < env.nodes; s++) begin
      flits[s] += bound_flits_from(s);
      port_flits += flits[s];
    end

    // frames not yet presented are dropped and the rest drains
    for (int p = 0; p < env.nodes; p++) begin
      env.auto_frames[p] = 0;
      env.drivers[p].pending.delete();
    end
    drain(2000000);

    bound_spread(flits, mean, low, high);
    report_traffic("bound_hotspot");
    $display("port %0d sent %.3f flit per cycle in the window, %.2f frames per source on average, %.3f to %.3f of the mean",
             BOUND_HOT, real'(port_flits) / window, mean, low, high);
    worst = board.bound_worst_frame;
    if (board.bound_checked == 0 || worst == null) tb_fail("no packet was held to its progress bound");
    $display("%0d packets within their progress bounds, longest %0d cycles, closest %.3f of its bound (%s, %0d flits ahead, bound %0d cycles)",
             board.bound_checked, board.bound_longest, board.bound_worst, worst.describe(), worst.ahead,
             board.bound_limit(worst) - worst.t_first_in);
    check_counters();
    check_kinds();
  endtask
