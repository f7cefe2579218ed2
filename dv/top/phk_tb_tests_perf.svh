  // offered-load sources

  // Headers come from a generator of their own per source, drawn the same way whatever the run,
  // so two runs with one seed offer identical frames and differ only in what the test changes.
  localparam int unsigned PERF_MAX_FLITS = 39;
  localparam int unsigned PERF_DEPTH = 2;

  bit perf_on = 0;
  real perf_load;
  int perf_class;
  int perf_dest;
  int unsigned perf_flits;
  int unsigned perf_fault_permille;
  bit perf_active[MAX_NODES];
  longint unsigned perf_state[MAX_NODES];
  real perf_credit[MAX_NODES];
  int unsigned perf_lengths[MAX_NODES][$];
  int unsigned perf_next_dest[MAX_NODES];
  int unsigned perf_next_class[MAX_NODES];
  int unsigned perf_next_flits[MAX_NODES];
  fault_e perf_next_fault[MAX_NODES];
  phk_tb_frame perf_frames[$];
  bit perf_fixed_payload = 0;
  int unsigned perf_payload_seed;
  int unsigned perf_redirect_permille;

  // open over each fairness window, for the arbitration probe of the 8x8 bench
  bit probe_window = 0;
  string probe_label;

  function automatic int unsigned perf_draw(int unsigned node, int unsigned range);
    longint unsigned x;
    x = perf_state[node];
    x ^= x >> 12;
    x ^= x << 25;
    x ^= x >> 27;
    perf_state[node] = x;
    return int'(((x * 64'h2545_F491_4F6C_DD1D) >> 32) % range);
  endfunction

  // Lengths are dealt without replacement from shuffled blocks of 1 to 39, so every length is
  // equally likely and each source averages exactly 20 flits per block. Drawing them
  // independently left a few percent of per-source spread from sampling alone.
  function automatic int unsigned perf_length(int unsigned node);
    int unsigned pick;
    int unsigned swap;
    if (perf_lengths[node].size() == 0) begin
      for (int unsigned flits = 1; flits <= PERF_MAX_FLITS; flits++) perf_lengths[node].push_back(flits);
      for (int unsigned i = PERF_MAX_FLITS - 1; i > 0; i--) begin
        pick = perf_draw(node, i + 1);
        swap = perf_lengths[node][i];
        perf_lengths[node][i] = perf_lengths[node][pick];
        perf_lengths[node][pick] = swap;
      end
    end
    return perf_lengths[node].pop_front();
  endfunction

  function automatic void perf_next(int unsigned node);
    int unsigned dest;
    int unsigned cls;
    int unsigned pick;
    int unsigned kind;
    fault_e faults[$];

    dest = perf_draw(node, NODES - 1);
    if (dest >= node) dest++;
    cls = perf_draw(node, NUM_CLASSES);
    pick = perf_draw(node, 1000);
    faults = env.generators[node].fault_list;
    kind = perf_draw(node, faults.size());
    perf_next_dest[node] = perf_dest >= 0 ? perf_dest : dest;
    perf_next_class[node] = perf_class >= 0 ? perf_class : cls;
    perf_next_flits[node] = perf_flits > 0 ? perf_flits : perf_length(node);
    perf_next_fault[node] = pick < perf_fault_permille ? faults[kind] : FAULT_NONE;
  endfunction

  function automatic void perf_seed(int unsigned seed);
    for (int unsigned p = 0; p < NODES; p++) begin
      perf_state[p] = (64'(seed) + 1) * 64'h9E37_79B9_7F4A_7C15 ^ (64'(p) + 1) * 64'hD1B5_4A32_D192_ED03;
      if (perf_state[p] == 0) perf_state[p] = 1;
      perf_lengths[p].delete();
      perf_credit[p] = 0.0;
      perf_next(p);
    end
  endfunction

  // each source keeps an unbounded queue as a flit credit and builds frames when its driver runs low
  always @(posedge clk) begin
    phk_tb_frame frame;
    int unsigned p;
    if (perf_on && !env.in_reset) begin
      for (p = 0; p < NODES; p++) begin
        if (!perf_active[p]) continue;
        perf_credit[p] += perf_load;
        while (perf_credit[p] >= real'(perf_next_flits[p]) && env.drivers[p].pending.size() < PERF_DEPTH) begin
          frame = env.generators[p].make_directed(p, perf_next_dest[p], perf_next_class[p], perf_next_flits[p],
                                                  KEEP_W, perf_next_fault[p]);
          if (perf_fixed_payload) perf_fill(frame);
          env.send(frame);
          perf_frames.push_back(frame);
          perf_credit[p] -= real'(perf_next_flits[p]);
          perf_next(p);
        end
      end
    end
  end

  task automatic perf_setup();
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
      perf_active[p] = 1;
    end
    env.model.drain_interval = 1;
    perf_on = 0;
    perf_class = 1;
    perf_dest = -1;
    perf_flits = 0;
    perf_fault_permille = 0;
  endtask

  task automatic perf_start(real load, int unsigned seed);
    perf_seed(seed);
    perf_load = load;
    perf_on = 1;
  endtask

  // the load of a running source changes without a drain, and its backlog is dropped
  task automatic perf_step(real load);
    for (int p = 0; p < env.nodes; p++) perf_credit[p] = 0.0;
    perf_load = load;
  endtask

  // frames not yet presented are dropped and the rest drains
  task automatic perf_stop();
    perf_on = 0;
    for (int p = 0; p < env.nodes; p++) env.drivers[p].pending.delete();
    drain();
    perf_frames.delete();
  endtask

  function automatic longint perf_from(int unsigned src);
    longint total;
    total = 0;
    for (int p = 0; p < env.nodes; p++) total += env.monitors[p].flits_from[src];
    return total;
  endfunction

  // delivered flits per source over the window, after the warm-up
  task automatic perf_window(int unsigned warmup, int unsigned window, output longint flits[MAX_NODES],
                             output real accepted);
    longint total;
    wait_cycles(warmup);
    for (int s = 0; s < env.nodes; s++) flits[s] = -perf_from(s);
    wait_cycles(window);
    total = 0;
    for (int s = 0; s < env.nodes; s++) begin
      flits[s] += perf_from(s);
      total += flits[s];
    end
    accepted = real'(total) / real'(NODES) / real'(window);
  endtask

  // per-source spread against the mean of the sources that send
  function automatic void perf_spread(longint flits[MAX_NODES], output real low, output real high);
    real mean;
    int count;
    mean = 0.0;
    count = 0;
    for (int s = 0; s < env.nodes; s++)
      if (perf_active[s]) begin
        mean += real'(flits[s]);
        count++;
      end
    if (count == 0 || mean <= 0.0) tb_fail("no flit delivered from the active sources in the window");
    mean /= count;
    low = 1.0e9;
    high = 0.0;
    for (int s = 0; s < env.nodes; s++)
      if (perf_active[s]) begin
        if (real'(flits[s]) / mean < low) low = real'(flits[s]) / mean;
        if (real'(flits[s]) / mean > high) high = real'(flits[s]) / mean;
      end
  endfunction

  // Spread that length sampling alone would give a fabric fair in packets: each source's mean
  // offered length over the frames it presented in the window, against the mean of those means.
  function automatic void perf_sampling(longint first, longint last, output real low, output real high,
                                        output int unsigned fewest, output int unsigned most);
    longint flits[MAX_NODES];
    longint frames[MAX_NODES];
    real length[MAX_NODES];
    real mean;
    int count;
    phk_tb_frame frame;
    for (int s = 0; s < env.nodes; s++) begin
      flits[s] = 0;
      frames[s] = 0;
    end
    foreach (perf_frames[i]) begin
      frame = perf_frames[i];
      if (frame.t_present < first || frame.t_present > last) continue;
      flits[frame.src] += frame.flits;
      frames[frame.src]++;
    end
    mean = 0.0;
    count = 0;
    fewest = '1;
    most = 0;
    for (int s = 0; s < env.nodes; s++)
      if (perf_active[s]) begin
        if (frames[s] == 0) tb_fail($sformatf("source %0d presented no frame in the window", s));
        length[s] = real'(flits[s]) / real'(frames[s]);
        mean += length[s];
        count++;
        if (frames[s] < fewest) fewest = int'(frames[s]);
        if (frames[s] > most) most = int'(frames[s]);
      end
    mean /= count;
    low = 1.0e9;
    high = 0.0;
    for (int s = 0; s < env.nodes; s++)
      if (perf_active[s]) begin
        if (length[s] / mean < low) low = length[s] / mean;
        if (length[s] / mean > high) high = length[s] / mean;
      end
  endfunction

  // one row per mesh row, north at the top, each source against the mean
  function automatic void perf_map(string label, longint flits[MAX_NODES]);
    real mean;
    int count;
    string line;
    mean = 0.0;
    count = 0;
    for (int s = 0; s < env.nodes; s++)
      if (perf_active[s]) begin
        mean += real'(flits[s]);
        count++;
      end
    mean /= count;
    $display("%s, delivered flits of each source over the mean", label);
    for (int y = MESH_Y - 1; y >= 0; y--) begin
      line = $sformatf("  y=%0d ", y);
      for (int x = 0; x < MESH_X; x++)
        line = {line, perf_active[y*MESH_X+x] ? $sformatf(" %5.3f", real'(flits[y*MESH_X+x]) / mean) : "     -"};
      $display("%s", line);
    end
  endfunction

  task automatic perf_plusargs(int unsigned warmup_default, int unsigned window_default, output int unsigned seed,
                               output int unsigned warmup, output int unsigned window);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("warmup=%d", warmup)) warmup = warmup_default;
    if (!$value$plusargs("window=%d", window)) window = window_default;
    $display("warm-up %0d cycles, window %0d cycles", warmup, window);
  endtask

  // +fair= programs the FAIR register before the run
  task automatic perf_fair();
    logic [31:0] value;
    if ($value$plusargs("fair=%h", value)) apb_write(REG_FAIR, value);
    apb_read(REG_FAIR, value);
    $display("FAIR 0x%08h: period %0.4f cycles per flit, window %0d epochs", value,
             real'(value[FAIR_PERIOD+:FAIR_PERIOD_W]) / 16.0, value[FAIR_WINDOW+:FAIR_WINDOW_W]);
  endtask

  // accepted throughput against offered load

  // The step at offered load 1.0 gives the verdict, so it has a window of its own.
  task automatic test_throughput();
    int unsigned seed;
    int unsigned warmup;
    int unsigned window;
    int unsigned final_window;
    int unsigned mixed;
    int unsigned steps;
    real loads[$];
    real accepted[2][$];
    real low[2][$];
    real high[2][$];
    real value;
    real spread_low;
    real spread_high;
    longint flits[MAX_NODES];
    string line;

    perf_plusargs(1000, 3000, seed, warmup, window);
    perf_fair();
    if (!$value$plusargs("final_window=%d", final_window)) final_window = 10000;
    if (!$value$plusargs("mixed=%d", mixed)) mixed = 1;
    $display("window at offered load 1.0: %0d cycles", final_window);
    perf_setup();

    // class 1 stepped until it stops rising, then at 1.0
    perf_start(0.2, seed);
    for (int step = 2; step <= 10; step++) begin
      perf_step(0.1 * step);
      perf_window(warmup, step == 10 ? final_window : window, flits, value);
      perf_spread(flits, spread_low, spread_high);
      loads.push_back(0.1 * step);
      accepted[0].push_back(value);
      low[0].push_back(spread_low);
      high[0].push_back(spread_high);
      $display("class 1, offered %.1f: accepted %.3f, per-source %.3f..%.3f of the mean", 0.1 * step, value,
               spread_low, spread_high);
      if (step > 2 && step < 10 && value < accepted[0][accepted[0].size()-2] + 0.01) step = 9;
    end
    perf_stop();

    // the same loads with the classes mixed
    steps = loads.size();
    if (mixed != 0) begin
      perf_class = -1;
      perf_start(loads[0], seed);
      foreach (loads[i]) begin
        perf_step(loads[i]);
        perf_window(warmup, i == steps - 1 ? final_window : window, flits, value);
        perf_spread(flits, spread_low, spread_high);
        accepted[1].push_back(value);
        low[1].push_back(spread_low);
        high[1].push_back(spread_high);
        $display("four classes, offered %.1f: accepted %.3f, per-source %.3f..%.3f of the mean", loads[i], value,
                 spread_low, spread_high);
      end
      perf_stop();
    end

    $display("offered  class 1 accepted  min/mean  max/mean  four classes accepted  min/mean  max/mean");
    foreach (loads[i]) begin
      line = $sformatf("%7.1f  %16.3f  %8.3f  %8.3f", loads[i], accepted[0][i], low[0][i], high[0][i]);
      if (mixed != 0)
        line = {line, $sformatf("  %21.3f  %8.3f  %8.3f", accepted[1][i], low[1][i], high[1][i])};
      $display("%s", line);
    end
    report_traffic("throughput");

    value = accepted[0][steps-1];
    line = $sformatf("saturation throughput, %0dx%0d, class 1 at offered load 1.0: %.3f flit per cycle per node",
                     MESH_X, MESH_Y, value);
    if (mixed != 0) line = {line, $sformatf(" (four classes %.3f)", accepted[1][steps-1])};
    line = {line, ", specification at least 0.40"};
    $display("%s: %s", line, value >= 0.40 ? "pass" : "fail");
    if (!(value >= 0.40)) tb_fail($sformatf("saturation throughput %.3f below the specification's 0.40", value));
  endtask

  // per-source share at offered load 1.0, adaptive and dimension order

  // The default window holds several hundred frames per source at saturation. Lengths come in
  // shuffled blocks of 39 that average 20 flits, so only the partial blocks at the two ends of
  // the window move a source's mean length, by a few percent at most.
  task automatic test_fairness();
    int unsigned seed;
    int unsigned warmup;
    int unsigned window;
    longint flits[2][MAX_NODES];
    longint first;
    real accepted[2];
    real low[2];
    real high[2];
    real sample_low[2];
    real sample_high[2];
    int unsigned fewest[2];
    int unsigned most[2];
    string names[2];
    string line;
    bit pass;

    perf_plusargs(2000, 40000, seed, warmup, window);
    perf_fair();
    names = '{"adaptive", "xy_only"};
    perf_setup();
    for (int mode = 0; mode < 2; mode++) begin
      apb_write(REG_CTRL, 32'(mode));
      perf_start(1.0, seed);
      wait_cycles(warmup);
      first = env.now + 1;
      probe_label = names[mode];
      probe_window = 1;
      perf_window(0, window, flits[mode], accepted[mode]);
      probe_window = 0;
      perf_sampling(first, first + window - 1, sample_low[mode], sample_high[mode], fewest[mode], most[mode]);
      perf_stop();
      perf_spread(flits[mode], low[mode], high[mode]);
      perf_map($sformatf("offered 1.0, %s", names[mode]), flits[mode]);
    end
    apb_write(REG_CTRL, 0);

    $display("routing   accepted  min/mean  max/mean  frames per source  sampling min/mean  max/mean");
    for (int mode = 0; mode < 2; mode++)
      $display("%-8s  %8.3f  %8.3f  %8.3f  %17s  %17.3f  %8.3f", names[mode], accepted[mode], low[mode], high[mode],
               $sformatf("%0d..%0d", fewest[mode], most[mode]), sample_low[mode], sample_high[mode]);
    report_traffic("fairness");

    pass = low[0] >= 0.85 && high[0] <= 1.15;
    line = $sformatf("fairness, %0dx%0d at offered load 1.0, adaptive: sources %.3f..%.3f of the mean", MESH_X,
                     MESH_Y, low[0], high[0]);
    line = {line, $sformatf(" (dimension order %.3f..%.3f), length sampling alone %.3f..%.3f", low[1], high[1],
                            sample_low[0], sample_high[0])};
    $display("%s, specification within 15%% (0.850..1.150): %s", line, pass ? "pass" : "fail");
    if (!pass)
      tb_fail($sformatf("adaptive per-source throughput %.3f..%.3f of the mean, outside the specification's 15%%",
                        low[0], high[0]));
  endtask

  // 63 sources into port 0 in class 1

  // Frames are all 20 flits here. A source gets about 16 frames in the window, too few for
  // its mean length to settle, and the spread would then measure length sampling.

  task automatic test_hotspot_far();
    int unsigned seed;
    int unsigned warmup;
    int unsigned window;
    longint flits[2][MAX_NODES];
    real accepted[2];
    real low[2];
    real high[2];
    string names[2];

    perf_plusargs(2000, 20000, seed, warmup, window);
    perf_fair();
    names = '{"adaptive", "xy_only"};
    perf_setup();
    perf_dest = 0;
    perf_flits = 20;
    perf_active[0] = 0;
    for (int mode = 0; mode < 2; mode++) begin
      apb_write(REG_CTRL, 32'(mode));
      perf_start(1.0, seed);
      perf_window(warmup, window, flits[mode], accepted[mode]);
      perf_stop();
      perf_spread(flits[mode], low[mode], high[mode]);
      perf_map($sformatf("hot spot at port 0, %s", names[mode]), flits[mode]);
    end
    apb_write(REG_CTRL, 0);

    $display("routing   port 0 rate  min/mean  max/mean");
    for (int mode = 0; mode < 2; mode++)
      $display("%-8s  %11.3f  %8.3f  %8.3f", names[mode], accepted[mode] * NODES, low[mode], high[mode]);
    report_traffic("hotspot_far");
    $display("far-source hot spot, %0dx%0d, adaptive: sources %.3f..%.3f of the mean share of port 0, %s: %s",
             MESH_X, MESH_Y, low[0], high[0], "test plan limit within 15% (0.850..1.150)",
             low[0] >= 0.85 && high[0] <= 1.15 ? "pass" : "fail");
    if (!(low[0] >= 0.85 && high[0] <= 1.15))
      tb_fail($sformatf("adaptive per-source share of port 0 %.3f..%.3f of the mean, outside 15%%", low[0],
                        high[0]));
  endtask

  // one frame in a hundred malformed, against the same offered frames all good

  // Payload is hashed from the seed, source and frame id. The bad frames draw from $urandom
  // while they are built, so payload drawn there would differ for every later good frame.
  function automatic logic [63:0] perf_mix(logic [63:0] value);
    value ^= value >> 30;
    value *= 64'hBF58_476D_1CE4_E5B9;
    value ^= value >> 27;
    value *= 64'h94D0_49BB_1331_11EB;
    value ^= value >> 31;
    return value;
  endfunction

  function automatic void perf_fill(phk_tb_frame frame);
    logic [63:0] base;
    base = perf_mix((64'(perf_payload_seed) << 40) ^ (64'(frame.src) << 32) ^ 64'(frame.id));
    foreach (frame.data[b])
      for (int w = 0; w < DATA_W / 64; w++)
        frame.data[b][64*w+:64] = perf_mix(base ^ 64'(b * (DATA_W / 64) + w + 1));
    frame.data[0][31:0] = frame.id;

    // good frames sent elsewhere at the rate of the bad ones, to show the noise of the method
    if (perf_mix(base ^ 64'hFFFF_FFFF) % 1000 < perf_redirect_permille) begin
      frame.dest = perf_mix(base ^ 64'hFFFF_FFFE) % (NODES - 1);
      if (frame.dest >= frame.src) frame.dest++;
      frame.tuser.dest = frame.dest;
    end
  endfunction

  // Every run starts from a fabric reset, so that no reservation, sequence number or store
  // content left by the run before changes the one measured. Later beats repeat the head's
  // TUSER, because junk drawn there from $urandom would differ between the runs.
  task automatic malformed_restart();
    env.request_reset(8);
    do @(posedge clk); while (!env.in_reset);
    wait_reset_done();
    perf_setup();
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].next_id = 1;
      env.drivers[p].junk_user = 0;
    end
  endtask

  // Port cycles inside the window that each frame held, from the cycle its first beat was
  // presented to its last beat. Cycles a head waits for TREADY belong to the frame that waits.
  function automatic void malformed_occupancy(longint first, longint last, output longint bad_frames,
                                              output longint bad_cycles, output longint all_cycles,
                                              output longint bad_beats, output longint all_beats);
    phk_tb_frame frame;
    longint from;
    longint to;
    bad_frames = 0;
    bad_cycles = 0;
    all_cycles = 0;
    bad_beats = 0;
    all_beats = 0;
    foreach (perf_frames[i]) begin
      frame = perf_frames[i];
      if (frame.t_present < 0 || frame.t_present > last) continue;
      if (frame.t_last_in >= 0 && frame.t_last_in < first) continue;
      from = frame.t_present < first ? first : frame.t_present;
      to = frame.t_last_in < 0 || frame.t_last_in > last ? last : frame.t_last_in;
      all_cycles += to - from + 1;
      if (frame.t_present >= first) all_beats += frame.beats;
      if (frame.fault == FAULT_NONE) continue;
      bad_cycles += to - from + 1;
      if (frame.t_present >= first) begin
        bad_frames++;
        bad_beats += frame.beats;
      end
    end
  endfunction

  // counter totals over the nodes, for what the bad frames changed at the ports
  task automatic malformed_tally(string label);
    counter_e indices[$];
    logic [31:0] value;
    longint total;
    string line;
    indices = '{CNT_RX_ERROR_TAILS, CNT_TX_ERROR_PACKETS, CNT_TX_DISCARDS, CNT_ADMIT_WAITS, CNT_SPACE_REQUESTS,
                CNT_ORDERED_SENT, CNT_OPEN_SENT};
    line = $sformatf("%s counters:", label);
    foreach (indices[i]) begin
      total = 0;
      for (int n = 0; n < env.nodes; n++) begin
        read_counter(n, indices[i], value);
        total += value;
      end
      line = {line, $sformatf(" %s %0d", indices[i].name(), total)};
    end
    $display("%s", line);
  endtask

  // One pair of runs, the first all good and the second with the bad or redirected frames.
  // Counters are read only where asked, because 64 nodes take over a thousand APB reads.
  task automatic malformed_pair(int unsigned seed, int unsigned warmup, int unsigned window, int unsigned permille,
                                int unsigned redirect, int unsigned load_pct, bit read_counters, string names[2],
                                output longint good[2], output longint bad_frames, output longint bad_cycles,
                                output longint all_cycles, output longint differ);
    longint flits[2][MAX_NODES];
    longint bad_beats;
    longint all_beats;
    longint first;
    real accepted;
    real rate[2];
    real fall;
    real share;

    perf_payload_seed = seed;
    perf_fixed_payload = 1;
    for (int run = 0; run < 2; run++) begin
      malformed_restart();

      // The faults of the bad frames are drawn from $urandom, so it is reseeded to keep them
      // apart from whatever the bench drew before the run.
      void'($urandom(seed));
      perf_fault_permille = run == 0 ? 0 : permille;
      perf_redirect_permille = run == 0 ? 0 : redirect;
      perf_start(real'(load_pct) / 100.0, seed);
      wait_cycles(warmup);
      good[run] = -env.scoreboard.good_flits_delivered;
      first = env.now + 1;
      perf_window(0, window, flits[run], accepted);
      good[run] += env.scoreboard.good_flits_delivered;
      rate[run] = real'(good[run]) / real'(NODES) / real'(window);
      if (run == 1)
        malformed_occupancy(first, first + window - 1, bad_frames, bad_cycles, all_cycles, bad_beats, all_beats);
      perf_stop();
      $display("seed %0d, %s: %0d good flits delivered in %0d cycles, %.4f flit per cycle per node", seed, names[run],
               good[run], window, rate[run]);
      report_traffic(names[run]);
      if (read_counters) begin
        check_counters();
        malformed_tally(names[run]);
      end
      check_kinds();
    end
    perf_fixed_payload = 0;
    perf_redirect_permille = 0;

    differ = 0;
    for (int s = 0; s < env.nodes; s++) if (flits[0][s] != flits[1][s]) differ++;
    share = real'(bad_cycles) / real'(all_cycles);
    fall = 1.0 - real'(good[1]) / real'(good[0]);
    $display("seed %0d, %s: %0d bad frames, %0d of %0d port cycles held by frames in the window (%.4f), %0d of %0d beats (%.4f)",
             seed, names[1], bad_frames, bad_cycles, all_cycles, share, bad_beats, all_beats,
             real'(bad_beats) / real'(all_beats));
    $display("seed %0d: good-packet throughput %.4f all good, %.4f %s, falls by %.4f of the all-good rate", seed,
             rate[0], rate[1], names[1], fall);
    $display("seed %0d: %0d of %0d sources delivered a different number of flits in the two windows", seed, differ,
             env.nodes);

    // malformed_sum.py reads this line
    $display("malformed pair: seed %0d good %0d %0d bad_cycles %0d all_cycles %0d bad_frames %0d", seed, good[0],
             good[1], bad_cycles, all_cycles, bad_frames);
  endtask

  // Pairs run on consecutive seeds. The throughput verdict needs the sum over many pairs, which
  // dv/top8/malformed_sum.py forms from the logs of several runs, so a run checks only delivery,
  // the error kinds and, on its first pair, the counters.
  task automatic test_malformed_load();
    int unsigned seed;
    int unsigned warmup;
    int unsigned window;
    int unsigned permille;
    int unsigned redirect;
    int unsigned load_pct;
    int unsigned pairs;
    string names[2];
    longint good[2];
    longint bad_frames;
    longint bad_cycles;
    longint all_cycles;
    longint differ;
    longint good_sum[2];
    longint bad_sum;
    longint all_sum;

    perf_plusargs(1500, 8000, seed, warmup, window);
    if (!$value$plusargs("permille=%d", permille)) permille = 10;
    if (!$value$plusargs("load_pct=%d", load_pct)) load_pct = 100;
    if (!$value$plusargs("redirect_permille=%d", redirect)) redirect = 0;
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 1;
    names = '{"all good", permille > 0 ? "malformed" : redirect > 0 ? "redirected" : "all good again"};
    $display("malformed_load: %0d pairs from seed %0d, %0d bad and %0d redirected frames in 1000", pairs, seed,
             permille, redirect);

    good_sum = '{0, 0};
    bad_sum = 0;
    all_sum = 0;
    for (int unsigned pair = 0; pair < pairs; pair++) begin
      malformed_pair(seed + pair, warmup, window, permille, redirect, load_pct, pair == 0, names, good, bad_frames,
                     bad_cycles, all_cycles, differ);
      good_sum[0] += good[0];
      good_sum[1] += good[1];
      bad_sum += bad_cycles;
      all_sum += all_cycles;

      // Both runs present the same frames on the same cycles after a reset, so with no bad
      // frame any difference is state that the reset left behind.
      if (permille == 0 && redirect == 0 && (good[0] != good[1] || differ != 0))
        tb_fail($sformatf("seed %0d: with no malformed frame the runs delivered %0d and %0d good flits, %0d sources differ",
                          seed + pair, good[0], good[1], differ));
      if (permille > 0 && bad_frames == 0) tb_fail($sformatf("seed %0d: no malformed frame started in the window",
                                                             seed + pair));
    end
    $display("malformed_load over %0d pairs: good flits %0d and %0d, a fall of %.4f against a share of %.4f", pairs,
             good_sum[0], good_sum[1], 1.0 - real'(good_sum[1]) / real'(good_sum[0]),
             real'(bad_sum) / real'(all_sum));
  endtask

  // fault injection reaches a tile by its instance path

  // The hit is armed on the whole path of the local input buffer, as the corner tests write it,
  // so that a prefix added inside a tile library is caught as well as a wrong node.
  task automatic test_fault_path();
    int slot_hit;
    int slot_miss;
    int unsigned node;
    int unsigned other;
    string target;
    logic [31:0] corrected;

    node = NODES > 27 ? 27 : NODES - 7;
    other = 2;
    target = buffer_path(node, PORT_LOCAL);
    slot_hit = phk_fault_pkg::phk_fault_add(target, 0, 0, 0, 3, -1);
    slot_miss = phk_fault_pkg::phk_fault_add($sformatf("gen_node[%0d].", other), 0, 0, 0, 3, -1);
    env.send(env.generators[node].make_directed(node, node + 1, 1, 4, KEEP_W));
    drain(5000);
    read_counter(node, CNT_ECC_CORRECTED, corrected);
    $display("fault at %s applied %0d, at gen_node[%0d] applied %0d, ECC_CORRECTED of node %0d is %0d", target,
             phk_fault_pkg::phk_fault_was_applied(slot_hit), other, phk_fault_pkg::phk_fault_was_applied(slot_miss),
             node, corrected);
    if (phk_fault_pkg::phk_fault_was_applied(slot_hit) == 0)
      tb_fail($sformatf("no RAM took the fault armed for %s", target));
    if (phk_fault_pkg::phk_fault_was_applied(slot_miss) != 0)
      tb_fail($sformatf("a fault armed for gen_node[%0d] hit a RAM with no traffic", other));
    phk_fault_pkg::phk_fault_clear();
  endtask
