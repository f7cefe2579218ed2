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

  // slow class at port 0 and the age order

  localparam longint BOUND_ZERO_WAIT = 63472;

  function automatic bit bound_between(int value, int first, int last);
    return first <= last ? value >= first && value <= last : value >= last && value <= first;
  endfunction

  // router on the XY path from src to dest
  function automatic bit bound_on_path(int unsigned src, int unsigned dest, int unsigned router);
    int sx;
    int sy;
    int dx;
    int dy;
    int rx;
    int ry;
    sx = src % env.mesh_x;
    sy = src / env.mesh_x;
    dx = dest % env.mesh_x;
    dy = dest / env.mesh_x;
    rx = router % env.mesh_x;
    ry = router / env.mesh_x;
    if (ry == sy && bound_between(rx, sx, dx)) return 1;
    return rx == dx && bound_between(ry, sy, dy);
  endfunction

  // Packets presented later than P that can still leave ahead of it. At the source router of P
  // each class VC of an input that carries later traffic can win once by round robin among the
  // heads at level 2047, and at every later router only the other VC of its input can.
  function automatic int unsigned bound_passes_allowed(phk_tb_frame frame, const ref phk_tb_frame frames[$]);
    bit along_row;
    bit along_column;
    along_row = 0;
    along_column = 0;
    foreach (frames[i]) begin
      phk_tb_frame other = frames[i];
      if (other.src == frame.src || other.dest != frame.dest || other.cls != frame.cls) continue;
      if (!bound_on_path(other.src, frame.dest, frame.src)) continue;
      if (other.src / env.mesh_x == frame.src / env.mesh_x) along_row = 1;
      else along_column = 1;
    end
    return 2 * (int'(along_row) + int'(along_column)) + frame.hops;
  endfunction

  // A later packet from a source whose path crosses the source router of P is counted when it
  // was presented one age window after the first beat of P was taken and left the port first.
  function automatic int unsigned bound_passes(phk_tb_frame frame, const ref phk_tb_frame frames[$],
                                               output phk_tb_frame first_pass);
    int unsigned passes;
    passes = 0;
    first_pass = null;
    foreach (frames[i]) begin
      phk_tb_frame other = frames[i];
      if (other.src == frame.src || other.dest != frame.dest || other.cls != frame.cls) continue;
      if (!other.delivered || other.t_first_out >= frame.t_first_out) continue;
      if (other.t_present < frame.t_first_in + env.model.age_window()) continue;
      if (!bound_on_path(other.src, frame.dest, frame.src)) continue;
      passes++;
      if (first_pass == null || other.t_present < first_pass.t_present) first_pass = other;
    end
    return passes;
  endfunction

  // later packets of the class from any other source that left the port ahead of P
  function automatic int unsigned bound_later_ahead(phk_tb_frame frame, const ref phk_tb_frame frames[$]);
    int unsigned count;
    count = 0;
    foreach (frames[i])
      if (frames[i].src != frame.src && frames[i].dest == frame.dest && frames[i].cls == frame.cls &&
          frames[i].delivered && frames[i].t_first_out < frame.t_first_out &&
          frames[i].t_present >= frame.t_first_in + env.model.age_window())
        count++;
    return count;
  endfunction

  // Ports 0 to 3 send class 0 to port 0 while every other source keeps a 288-flit frame of the
  // slow class waiting for it. Routes are XY, so the ports can tell when a later packet shares
  // the path of an earlier one.
  task automatic test_bound_weighted();
    int unsigned slow_class;
    int unsigned slow_weight;
    int unsigned class0_weight;
    int unsigned class0_sources;
    int unsigned rate;
    int unsigned window;
    int unsigned held_sources;
    int unsigned held_min;
    int unsigned held_delay;
    int unsigned held_cycles;
    int unsigned first_held;
    int unsigned filler;
    int unsigned stopped;
    longint start;
    logic [31:0] weights;
    longint fair_round;
    longint waited;
    longint longest;
    longint held_longest;
    int unsigned checked;
    int unsigned past_zero;
    int unsigned over;
    int unsigned passes;
    int unsigned allowed;
    int unsigned worst_passes;
    int unsigned worst_allowed;
    int unsigned held_past;
    phk_tb_frame frames[$];
    phk_tb_frame held[$];
    phk_tb_frame chain[$];
    phk_tb_frame first_pass;
    phk_tb_frame worst;
    phk_tb_scoreboard board;

    board = env.scoreboard;
    if (!$value$plusargs("slow_class=%d", slow_class)) slow_class = 1;
    if (!$value$plusargs("slow_weight=%d", slow_weight)) slow_weight = 1;
    if (!$value$plusargs("class0_weight=%d", class0_weight)) class0_weight = 16;
    if (!$value$plusargs("class0_sources=%d", class0_sources)) class0_sources = env.mesh_x;
    if (!$value$plusargs("rate=%d", rate)) rate = 192;
    if (!$value$plusargs("window=%d", window)) window = 200000;
    if (!$value$plusargs("held_sources=%d", held_sources)) held_sources = 0;
    if (!$value$plusargs("held_min=%d", held_min)) held_min = 4;
    if (!$value$plusargs("held_delay=%d", held_delay)) held_delay = 400;
    if (!$value$plusargs("held_cycles=%d", held_cycles)) held_cycles = 72000;
    if (slow_class == 0 || slow_class >= NUM_CLASSES) tb_fail($sformatf("slow class %0d is not 1 to 3", slow_class));
    if (class0_sources + held_sources >= env.nodes) tb_fail("no source left for the slow class");
    first_held = env.nodes - held_sources;
    filler = 1;
    stopped = 2;
    if (held_sources > 0 && (filler >= class0_sources || stopped >= class0_sources))
      tb_fail("the held case needs at least three class 0 sources");
    if (held_sources > 0 && held_cycles >= window) tb_fail("the held sources must be released inside the window");

    // Only class 0 and the slow class request, so the slow class receives its part of the
    // weights of those two.
    weights = {NUM_CLASSES{8'(WEIGHT_RESET)}};
    weights[7:0] = 8'(class0_weight);
    weights[8*slow_class+:8] = 8'(slow_weight);
    apb_write(REG_CTRL, 32'(1) << CTRL_XY_ONLY);
    apb_write(REG_C0_RATE, rate);
    apb_write(REG_CLASS_WEIGHT, weights);
    fair_round = longint'(env.nodes - class0_sources) * MAX_FLITS * 256 * (class0_weight + slow_weight) /
                 ((256 - rate) * slow_weight);
    $display("slow class %0d at port %0d, weights %08h, C0_RATE %0d, %0d class 0 sources, fair round %0d cycles, window %0d cycles",
             slow_class, BOUND_HOT, weights, rate, class0_sources, fair_round, window);

    // The pool of the stopped port goes to the filler before its hot-spot frames.
    if (held_sources > 0) begin
      apb_write(REG_STALL_LIMIT, 0);
      env.sinks[stopped].mode = SINK_DEAD;
      env.scoreboard.draining[stopped] = 0;
      env.send(env.generators[filler].make_directed(filler, stopped, slow_class, 48, KEEP_W));
      chain.push_back(env.generators[filler].make_directed(filler, stopped, slow_class, MAX_FLITS, KEEP_W));
      env.send(chain[0]);
    end

    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].hot_dest = BOUND_HOT;
      env.generators[p].min_flits = MAX_FLITS;
      env.generators[p].max_flits = MAX_FLITS;
      env.generators[p].full_beats = 1;
      env.generators[p].fast = 1;
      env.generators[p].fixed_class = p < class0_sources ? 0 : slow_class;
      env.generators[p].keep_made = 1;
      env.drivers[p].idle_pct = 0;
      if (p != int'(stopped) || held_sources == 0) env.sinks[p].mode = SINK_ALWAYS;
      env.auto_frames[p] = p >= first_held ? 0 : 1000;
    end
    env.model.drain_interval = 1;

    // Each held source fills its share at the stopped port with a 48-flit packet, whose
    // acknowledgement does not come while the sink is stopped. Its next packet there, a short
    // one, asks for a lease that the pool, held by the filler, cannot grant, so it waits at
    // admission with TREADY low, and the 288-flit frame P to port 0 presented behind it is held
    // until the sink runs again. P is presented only when the short packet is wholly in the
    // ingress queue, and the queue depth is not visible from the ports, so each held source
    // tries another length.
    if (held_sources > 0) begin
      wait_cycles(held_delay);
      start = env.now;
      while (chain[0].t_last_in < 0) begin
        @(posedge clk);
        if (env.now - start > 20000) tb_fail("the filler did not take the pool of the stopped port");
      end
      for (int unsigned p = first_held; p < env.nodes; p++) begin
        chain.delete();
        chain.push_back(env.generators[p].make_directed(p, stopped, slow_class, 48, KEEP_W));
        chain.push_back(env.generators[p].make_directed(p, stopped, slow_class, held_min + p - first_held,
                                                           KEEP_W));
        chain.push_back(env.generators[p].make_directed(p, BOUND_HOT, slow_class, MAX_FLITS, KEEP_W));
        foreach (chain[i]) env.send(chain[i]);
        held.push_back(chain[2]);
      end
      wait_cycles(held_cycles);
      env.sinks[stopped].mode = SINK_ALWAYS;
      env.scoreboard.resume(stopped, env.now);
      $display("port %0d stopped until cycle %0d, its pool held by node %0d", stopped, env.now, filler);
      window -= held_cycles;
    end

    // a held source keeps its frames, which may still wait behind the queued one
    wait_cycles(window);
    for (int p = 0; p < env.nodes; p++) begin
      env.auto_frames[p] = 0;
      if (p < first_held) env.drivers[p].pending.delete();
    end
    drain(2000000);
    report_traffic("bound_weighted");
    check_counters();
    check_kinds();

    for (int p = 0; p < env.nodes; p++)
      foreach (env.generators[p].made[i])
        if (env.generators[p].made[i].cls == slow_class && env.generators[p].made[i].dest == BOUND_HOT)
          frames.push_back(env.generators[p].made[i]);

    // waits and the age order of the slow class
    checked = 0;
    past_zero = 0;
    over = 0;
    longest = 0;
    worst = null;
    worst_passes = 0;
    worst_allowed = 0;
    foreach (frames[i]) begin
      phk_tb_frame frame = frames[i];
      if (!frame.delivered || frame.outcome != OUTCOME_GOOD) continue;
      checked++;
      waited = frame.t_first_out - frame.t_present;
      if (waited > longest) longest = waited;
      if (waited >= BOUND_ZERO_WAIT + 32 * frame.hops) past_zero++;
      passes = bound_passes(frame, frames, first_pass);
      allowed = bound_passes_allowed(frame, frames);
      $display("class %0d src %2d: presented %7d, in %7d, out %7d, wait %6d, later ahead %2d, of its path %2d, allowed %2d",
               slow_class, frame.src, frame.t_present, frame.t_first_in, frame.t_first_out, waited,
               bound_later_ahead(frame, frames), passes, allowed);
      if (worst == null || int'(passes) - int'(allowed) > int'(worst_passes) - int'(worst_allowed)) begin
        worst = frame;
        worst_passes = passes;
        worst_allowed = allowed;
      end
      if (passes > allowed) begin
        over++;
        $display("age order: %s presented at cycle %0d waited %0d cycles and left after %0d later packets of its path, %0d allowed, the earliest presented at cycle %0d (%s)",
                 frame.describe(), frame.t_present, waited, passes, allowed, first_pass.t_present,
                 first_pass.describe());
      end
    end
    $display("class %0d: %0d packets delivered, longest wait %0d cycles to the first beat out, %0d waited past %0d cycles plus 32 per hop",
             slow_class, checked, longest, past_zero, BOUND_ZERO_WAIT);
    if (worst != null)
      $display("most later packets ahead: %0d against %0d allowed, %s presented at cycle %0d",
               worst_passes, worst_allowed, worst.describe(), worst.t_present);
    $display("%0d packets within their progress bounds, longest %0d cycles, closest %.3f of its bound",
             board.bound_checked, board.bound_longest, board.bound_worst);

    // every held frame is within its bound through the watchdog, and one must have been held
    held_past = 0;
    held_longest = 0;
    foreach (held[i]) begin
      if (!held[i].delivered) tb_fail($sformatf("%s was not delivered", held[i].describe()));
      $display("held %s: presented at cycle %0d, first beat taken at %0d, out at %0d, bound %0d cycles from the first beat in (%0d flits ahead)",
               held[i].describe(), held[i].t_present, held[i].t_first_in, held[i].t_first_out,
               board.bound_limit(held[i]) - held[i].t_first_in, held[i].ahead);
      if (held[i].t_first_in - held[i].t_present > held_longest) held_longest = held[i].t_first_in - held[i].t_present;
      if (held[i].t_first_in - held[i].t_present > BOUND_ZERO_WAIT) held_past++;
    end
    if (held_sources > 0 && held_past == 0)
      tb_fail($sformatf("no held frame had its first beat held past %0d cycles, longest %0d", BOUND_ZERO_WAIT,
                        held_longest));

    if (checked == 0) tb_fail($sformatf("no class %0d packet was delivered", slow_class));
    if (past_zero == 0)
      tb_fail($sformatf("no class %0d packet waited past %0d cycles, longest %0d", slow_class, BOUND_ZERO_WAIT,
                        longest));
    if (over > 0)
      tb_fail($sformatf("%0d class %0d packets left after more later packets of their path than round robin allows",
                        over, slow_class));
  endtask
