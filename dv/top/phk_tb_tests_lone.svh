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

  // admission counters of one node: waits, packets sent open, requests, packets sent ordered
  task automatic lone_modes(int unsigned node, output longint counts[4]);
    int unsigned index[4];
    logic [31:0] value;
    index = '{CNT_ADMIT_WAITS, CNT_OPEN_SENT, CNT_SPACE_REQUESTS, CNT_ORDERED_SENT};
    foreach (index[i]) begin
      read_counter(node, index[i], value);
      counts[i] = value;
    end
  endtask

  // 1-flit frames of full beats to the 15 other ports in random classes, then 2-flit frames
  // of the same kind. Each phase starts after 320 cycles without a transfer at any port, so no
  // packet of the 60 flows is outstanding when the first head of each is decided.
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
      $display("lone source %0d, %0d-flit frames: %0d sent open, %0d ordered, %0d space requests, %0d waited at admission",
               src, sizes[k], later[1] - earlier[1], later[3] - earlier[3], later[2] - earlier[2], later[0] - earlier[0]);
    end

    lone_verdict(src, min_rate, labels, rates);
  endtask

  // count frames of full beats to uniform other ports in class 1
  function automatic void lone_uniform_count(int unsigned src, int unsigned size, int unsigned count,
                                             ref phk_tb_frame frames[$]);
    frames.delete();
    for (int i = 0; i < int'(count); i++) begin
      int unsigned to;
      to = $urandom_range(NODES - 2);
      if (to >= src) to++;
      frames.push_back(env.generators[src].make_directed(src, to, 1, size, KEEP_W));
    end
  endfunction

  // Port 5 alone sends 600 49-flit frames (13 pages) and then 300 64-flit frames (16 pages) to
  // uniform other ports in class 1, each phase after 320 idle cycles. Only the first packet to
  // each port waits for a grant: it asks for 12, and its send asks ahead for 13, so the port
  // keeps a lease of 14 there and every later 49-flit packet fits. A 64-flit packet fits the 26
  // pages held and asks ahead again. Both phases must reach 0.90 flit per cycle at the ingress.
  // A source that returned its lease when idle would wait a round trip on most packets.
  task automatic test_lone_source_long();
    int unsigned src;
    int unsigned min_rate;
    int unsigned sizes[2];
    int unsigned counts[2];
    phk_tb_frame frames[$];
    string labels[$];
    real rates[$];
    real rate;
    longint earlier[4];
    longint later[4];

    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 90;
    if (!$value$plusargs("src=%d", src)) src = 5;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;

    sizes = '{49, 64};
    counts = '{600, 300};
    foreach (sizes[k]) begin
      lone_uniform_count(src, sizes[k], counts[k], frames);
      lone_modes(src, earlier);
      while (env.now - env.last_activity < LONE_IDLE_CYCLES) @(posedge clk);
      labels.push_back($sformatf("%0d-flit frames, uniform destinations", sizes[k]));
      lone_phase(src, labels[labels.size() - 1], frames, rate);
      rates.push_back(rate);
      lone_modes(src, later);
      $display("lone source %0d, %0d-flit frames: %0d space requests, %0d waited at admission", src, sizes[k],
               later[2] - earlier[2], later[0] - earlier[0]);
    end
    lone_verdict(src, min_rate, labels, rates);
  endtask

  // Node 27 of the 8x8 build alone sends 1,000 9-flit frames (3 pages) and then 500 16-flit
  // frames (4 pages) to uniform other ports in class 1, each phase after 1,100 idle cycles. The
  // share is 2 pages, so the first packet to each of the 63 ports waits for a request round
  // trip, as Known limitations state, and the port keeps a lease of 4 there. The 9-flit phase
  // is therefore measured from the frame after the last first visit, and the 16-flit phase,
  // whose packets all find a lease, whole. Both must reach 0.90 flit per cycle at the ingress.
  task automatic test_lone_source_medium();
    int unsigned src;
    int unsigned min_rate;
    int unsigned sizes[2];
    int unsigned counts[2];
    int last_first;
    bit visited[MAX_NODES];
    longint flits;
    phk_tb_frame frames[$];
    string labels[$];
    real rates[$];
    real rate;

    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 90;
    if (!$value$plusargs("src=%d", src)) src = 27 % NODES;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;

    sizes = '{9, 16};
    counts = '{1000, 500};
    foreach (sizes[k]) begin
      lone_uniform_count(src, sizes[k], counts[k], frames);
      while (env.now - env.last_activity < 1100) @(posedge clk);
      labels.push_back($sformatf("%0d-flit frames, uniform destinations", sizes[k]));
      lone_phase(src, labels[labels.size() - 1], frames, rate);
      if (k != 0) begin
        rates.push_back(rate);
        continue;
      end
      foreach (visited[p]) visited[p] = 0;
      last_first = -1;
      foreach (frames[i]) begin
        if (!visited[frames[i].dest]) last_first = i;
        visited[frames[i].dest] = 1;
      end
      if (last_first + 1 >= frames.size()) tb_fail("the 9-flit phase visited a port for the first time in its last frame");
      flits = 0;
      for (int i = last_first + 1; i < frames.size(); i++) flits += frames[i].flits;
      rate = real'(flits) / real'(frames[frames.size() - 1].t_last_in - frames[last_first + 1].t_first_in + 1);
      labels[labels.size() - 1] = $sformatf("9-flit frames after the last first visit (frame %0d)", last_first);
      rates.push_back(rate);
    end
    lone_verdict(src, min_rate, labels, rates);
  endtask

  // One flow of 1-flit frames back to back to a port one hop away. The share of 12 pages holds
  // 6 packets, fewer than the round trip of an acknowledgement, so the stream asks ahead and
  // doubles its holding (24, then 48 pages) until it covers the round trip, and keeps it
  // because nobody else asks there. After the first 200 frames the stream must run at 0.97 flit
  // per cycle or more at the ingress, and over all 3,000 frames at 0.90 or more.
  task automatic test_stream_short();
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned warm;
    longint start;
    real whole;
    real settled;
    phk_tb_frame frames[$];

    src = $urandom_range(NODES - 1);
    dest = src % MESH_X == MESH_X - 1 ? src - 1 : src + 1;
    cls = $urandom_range(NUM_CLASSES - 1);
    warm = 200;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    for (int i = 0; i < 3000; i++) begin
      frames.push_back(env.generators[src].make_directed(src, dest, cls, 1, KEEP_W));
      env.send(frames[i]);
    end
    start = env.now;
    while (frames[frames.size() - 1].t_last_in < 0) begin
      @(posedge clk);
      if (env.now - start > 40 * frames.size()) tb_fail("the stream stopped");
    end
    drain(20000);
    whole = real'(frames.size()) / real'(frames[frames.size() - 1].t_last_in - frames[0].t_first_in + 1);
    settled = real'(frames.size() - warm) / real'(frames[frames.size() - 1].t_last_in - frames[warm].t_first_in + 1);
    $display("stream %0d -> %0d class %0d, 1-flit frames: %.3f flit/cycle over %0d frames, %.3f after the first %0d",
             src, dest, cls, whole, frames.size(), settled, warm);
    check_counters();
    check_kinds();
    if (settled < 0.97) tb_fail($sformatf("the stream ran at %.3f flit/cycle after %0d frames, below 0.97", settled, warm));
    if (whole < 0.90) tb_fail($sformatf("the stream ran at %.3f flit/cycle over the run, below 0.90", whole));
  endtask
