  // a lone source at its port rate

  localparam int unsigned LONE_FLITS = 1200;

  // Frames of one phase, presented back to back. The rate is the flits taken at the
  // ingress over the cycles from the first beat to the last, and the rate delivered over the
  // destinations is printed beside it.
  task automatic lone_phase(int unsigned src, string label, phk_tb_frame frames[$], output real rate);
    longint first;
    longint last;
    longint flits;
    longint start;
    longint out_first;
    longint out_last;
    longint out_beats;
    real delivered;

    for (int p = 0; p < env.nodes; p++) env.monitors[p].first_beat = -1;
    out_beats = 0;
    for (int p = 0; p < env.nodes; p++) out_beats -= env.monitors[p].beats;
    flits = 0;
    foreach (frames[i]) begin
      flits += frames[i].flits;
      env.send(frames[i]);
    end
    start = env.now;
    while (frames[frames.size() - 1].t_last_in < 0) begin
      @(posedge clk);
      if (env.now - start > 40 * flits) tb_fail($sformatf("%s: the source stopped", label));
    end
    drain(20000);
    first = frames[0].t_first_in;
    last = frames[frames.size() - 1].t_last_in;
    rate = real'(flits) / real'(last - first + 1);

    out_first = -1;
    out_last = -1;
    for (int p = 0; p < env.nodes; p++) begin
      out_beats += env.monitors[p].beats;
      if (env.monitors[p].first_beat < 0) continue;
      if (out_first < 0 || env.monitors[p].first_beat < out_first) out_first = env.monitors[p].first_beat;
      if (env.monitors[p].last_activity > out_last) out_last = env.monitors[p].last_activity;
    end
    delivered = real'(out_beats) / real'(out_last - out_first + 1);
    $display("lone source %0d, %s: %0d frames, %0d flits in %0d cycles, %.3f flit/cycle taken, %.3f delivered", src,
             label, frames.size(), flits, last - first + 1, rate, delivered);
  endtask

  // frames of full beats to uniform other ports, in class 1 or in a random class per frame
  function automatic void lone_uniform(int unsigned src, int unsigned size, bit random_class,
                                       ref phk_tb_frame frames[$]);
    frames.delete();
    for (int i = 0; i < int'(LONE_FLITS / size); i++) begin
      int unsigned to;
      int unsigned cls;
      to = $urandom_range(NODES - 2);
      if (to >= src) to++;
      cls = random_class ? $urandom_range(NUM_CLASSES - 1) : 1;
      frames.push_back(env.generators[src].make_directed(src, to, cls, size, KEEP_W));
    end
  endfunction

  // every phase at the threshold, then the counter and error kind checks
  task automatic lone_verdict(int unsigned src, int unsigned min_rate, string labels[$], real rates[$]);
    string slow;
    slow = "";
    foreach (rates[i]) begin
      $display("%-60s %.3f", labels[i], rates[i]);
      if (rates[i] * 100.0 >= real'(min_rate)) continue;
      if (slow != "") slow = {slow, ", "};
      slow = {slow, $sformatf("%s %.3f", labels[i], rates[i])};
    end
    check_counters();
    check_kinds();
    if (slow != "") tb_fail($sformatf("lone source %0d below %0d%% of the port rate: %s", src, min_rate, slow));
  endtask

  // bursts of four frames of 1 to 8 flits, the burst k to dests[k % 2] in classes[k % 2]
  function automatic void lone_bursts(int unsigned src, int unsigned dests[2], int unsigned classes[2],
                                      ref phk_tb_frame frames[$]);
    int unsigned flits;
    int unsigned burst;
    flits = 0;
    burst = 0;
    frames.delete();
    while (flits < LONE_FLITS) begin
      for (int i = 0; i < 4; i++) begin
        frames.push_back(env.generators[src].make_directed(src, dests[burst % 2], classes[burst % 2],
                                                           $urandom_range(8, 1), KEEP_W));
        flits += frames[frames.size() - 1].flits;
      end
      burst++;
    end
  endfunction

  // One source and no other traffic, every sink ready. Every phase must reach the rate
  // threshold of the single-flow stream test.
  task automatic test_lone_source();
    int unsigned src;
    int unsigned dest;
    int unsigned second;
    int unsigned cls;
    int unsigned other_cls;
    int unsigned min_rate;
    int unsigned dests[2];
    int unsigned classes[2];
    int unsigned sizes[3];
    phk_tb_frame frames[$];
    string labels[$];
    real rates[$];
    real rate;

    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 90;
    if (!$value$plusargs("src=%d", src)) src = $urandom_range(NODES - 1);
    dest = $urandom_range(NODES - 2);
    if (dest >= src) dest++;
    do second = $urandom_range(NODES - 1); while (second == src || second == dest);
    cls = $urandom_range(NUM_CLASSES - 1);
    other_cls = (cls + 1 + $urandom_range(NUM_CLASSES - 2)) % NUM_CLASSES;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;

    // class 1 to the other ports
    sizes = '{1, 2, 4};
    foreach (sizes[k]) begin
      lone_uniform(src, sizes[k], 0, frames);
      labels.push_back($sformatf("%0d-flit frames, uniform destinations", sizes[k]));
      lone_phase(src, labels[labels.size() - 1], frames, rate);
      rates.push_back(rate);
    end

    // its own port, a class per frame
    frames.delete();
    for (int i = 0; i < int'(LONE_FLITS); i++)
      frames.push_back(env.generators[src].make_directed(src, src, $urandom_range(NUM_CLASSES - 1), 1, KEEP_W));
    labels.push_back("1-flit frames to its own port, random class");
    lone_phase(src, labels[labels.size() - 1], frames, rate);
    rates.push_back(rate);

    // bursts in two classes, to two ports, in one flow
    dests = '{dest, dest};
    classes = '{cls, other_cls};
    lone_bursts(src, dests, classes, frames);
    labels.push_back($sformatf("bursts alternating classes %0d and %0d to port %0d", cls, other_cls, dest));
    lone_phase(src, labels[labels.size() - 1], frames, rate);
    rates.push_back(rate);
    dests = '{dest, second};
    classes = '{cls, cls};
    lone_bursts(src, dests, classes, frames);
    labels.push_back($sformatf("bursts alternating ports %0d and %0d in class %0d", dest, second, cls));
    lone_phase(src, labels[labels.size() - 1], frames, rate);
    rates.push_back(rate);
    dests = '{dest, dest};
    lone_bursts(src, dests, classes, frames);
    labels.push_back($sformatf("bursts in one flow to port %0d class %0d", dest, cls));
    lone_phase(src, labels[labels.size() - 1], frames, rate);
    rates.push_back(rate);

    lone_verdict(src, min_rate, labels, rates);
  endtask

  localparam int unsigned LONE_IDLE_CYCLES = 320;

  // admission counters of one node: waits, then packets sent open, reserved and ordered
  task automatic lone_modes(int unsigned node, output longint counts[4]);
    int unsigned index[4];
    logic [31:0] value;
    index = '{CNT_ADMIT_WAITS, CNT_OPEN_SENT, CNT_RESERVED_SENT, CNT_ORDERED_SENT};
    foreach (index[i]) begin
      read_counter(node, index[i], value);
      counts[i] = value;
    end
  endtask

  // 1-flit frames of full beats to the 15 other ports in random classes, then 2-flit frames
  // of the same kind. Each phase starts after 320 cycles without a transfer at any port, over
  // two idle periods, so every one of the 60 flows is idle when its first head is decided.
  task automatic test_lone_source_classes();
    int unsigned src;
    int unsigned min_rate;
    int unsigned sizes[2];
    phk_tb_frame frames[$];
    string labels[$];
    real rates[$];
    real rate;
    longint earlier[4];
    longint later[4];

    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 90;
    if (!$value$plusargs("src=%d", src)) src = $urandom_range(NODES - 1);
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;

    sizes = '{1, 2};
    foreach (sizes[k]) begin
      lone_uniform(src, sizes[k], 1, frames);
      lone_modes(src, earlier);
      while (env.now - env.last_activity < LONE_IDLE_CYCLES) @(posedge clk);
      labels.push_back($sformatf("%0d-flit frames, uniform destinations and classes", sizes[k]));
      lone_phase(src, labels[labels.size() - 1], frames, rate);
      rates.push_back(rate);
      lone_modes(src, later);
      $display("lone source %0d, %0d-flit frames: %0d sent open, %0d reserved, %0d ordered, %0d waited at admission",
               src, sizes[k], later[1] - earlier[1], later[2] - earlier[2], later[3] - earlier[3], later[0] - earlier[0]);
    end

    lone_verdict(src, min_rate, labels, rates);
  endtask
