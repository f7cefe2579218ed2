  // held destination space

  localparam int unsigned SPACE_SHARE = share_pages(NODES);
  localparam int unsigned SPACE_POOL = pool_pages(NODES);
  localparam int unsigned SPACE_LIMIT = 20000;
  localparam int unsigned SPACE_GRANT_TIME = 500;

  function automatic int unsigned space_cost(int unsigned flits);
    return flits <= 2 * PAGE_FLITS ? 2 : (flits + PAGE_FLITS - 1) / PAGE_FLITS;
  endfunction

  task automatic space_wait_delivered(phk_tb_frame frame, longint limit = SPACE_LIMIT);
    longint start;
    start = env.now;
    while (!frame.resolved) begin
      @(posedge clk);
      if (env.now - start > limit) tb_fail($sformatf("%s not delivered within %0d cycles", frame.describe(), limit));
    end
    if (!frame.delivered) tb_fail($sformatf("%s was not delivered", frame.describe()));
  endtask

  // poll DRAINED bit dest of src until it reads 1
  task automatic space_wait_drained(int unsigned src, int unsigned dest, longint limit = 2000);
    bit drained;
    longint start;
    start = env.now;
    do begin
      read_drained(src, dest, drained);
      if (env.now - start > limit)
        tb_fail($sformatf("DRAINED bit %0d of node %0d still reads 0 after %0d cycles", dest, src, limit));
    end while (!drained);
  endtask

  // counter deltas at a node: open, ordered, requests, waits
  task automatic space_expect(int unsigned node, inout logic [31:0] earlier[4], input int unsigned requests,
                              input int unsigned waits, input string step);
    logic [31:0] now_modes[4];
    read_modes(node, now_modes);
    $display("%s: node %0d %0d open, %0d ordered, %0d requests, %0d waits", step, node, now_modes[0] - earlier[0],
             now_modes[1] - earlier[1], now_modes[2] - earlier[2], now_modes[3] - earlier[3]);
    if (now_modes[2] - earlier[2] != requests || now_modes[3] - earlier[3] != waits)
      tb_fail($sformatf("%s: node %0d sent %0d requests and waited %0d times, expected %0d and %0d", step, node,
                        now_modes[2] - earlier[2], now_modes[3] - earlier[3], requests, waits));
    earlier = now_modes;
  endtask

  task automatic space_send_one(int unsigned src, int unsigned dest, int unsigned cls, int unsigned flits);
    phk_tb_frame frame;
    frame = env.generators[src].make_directed(src, dest, cls, flits, KEEP_W);
    env.send(frame);
    space_wait_delivered(frame);
    space_wait_drained(src, dest);
    wait_cycles(40);
  endtask

  // the frame enters the mesh whole, and the grant of any request it made has time to arrive
  task automatic space_send_entered(phk_tb_frame frame, string what);
    longint start;
    env.send(frame);
    start = env.now;
    while (frame.t_last_in < 0) begin
      @(posedge clk);
      if (env.now - start > SPACE_LIMIT) tb_fail($sformatf("%s was not taken whole at its port", what));
    end
    wait_cycles(SPACE_GRANT_TIME);
  endtask

  // SPACE_REQUESTS and ADMIT_WAITS from a source to two other ports of an idle 4x4 fabric,
  // where the share is 12 pages, the pool 74 and every lease 0 at the start. Costs: 48 flits
  // 12 pages, 49 flits 13, 96 flits 24.
  //
  // Port a, each packet acknowledged before the next:
  //   48 flits: sent into the share, free 0 < 12, so it asks ahead for
  //     min(72, 74, max(12, 12)) = 12. Lease 12. 1 request, no wait
  //   96 flits, 2,000 cycles later: the lease stays, 24 free, sent, free 0, asks for
  //     min(72, 62, max(24, 24)) = 24. Lease 36. 1 request, no wait
  // Port b:
  //   49 flits: 12 free, waits and asks for min(72, 74, max(1, 12)) = 12. The grant leaves 24
  //     free, the head is sent with 11 left, returns 11 and asks for
  //     min(72, 73, max(13, 13)) = 13. Lease 14, 26 held. 2 requests, 1 wait
  //   sink stopped, seven 49-flit packets, each once the one before has entered:
  //     1st 13 left; 2nd 0 left, asks for min(72, 60, max(13, 26)) = 26, lease 40;
  //     3rd 13 left; 4th 0 left, asks for min(72, 34, max(13, 52)) = 34, lease 74, 86 held;
  //     5th 21 left; 6th 8 left and 8 + 74 - 74 < 13, so no request;
  //     7th waits, makes no request and is sent only after the sink runs. 2 requests, 1 wait
  task automatic test_space_requests();
    int unsigned src;
    int unsigned near;
    int unsigned far;
    int unsigned cls;
    logic [31:0] modes[4];
    phk_tb_frame held[$];

    if (SPACE_SHARE != 12 || SPACE_POOL != 74 || space_cost(49) != 13 || space_cost(96) != 24)
      tb_fail("space_requests is worked for the 4x4 share of 12 pages and pool of 74");
    src = $urandom_range(NODES - 1);
    near = src % MESH_X == MESH_X - 1 ? src - 1 : src + 1;
    do far = $urandom_range(NODES - 1); while (far == src || far == near);
    cls = $urandom_range(NUM_CLASSES - 1);
    $display("source %0d, ports %0d and %0d, class %0d", src, near, far, cls);
    apb_write(REG_STALL_LIMIT, 0);
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    read_modes(src, modes);

    // port a
    space_send_one(src, near, cls, 48);
    space_expect(src, modes, 1, 0, "48 flits, the share");
    wait_cycles(2000);
    space_send_one(src, near, cls, 96);
    space_expect(src, modes, 1, 0, "96 flits into the kept lease");

    // port b
    space_send_one(src, far, cls, 49);
    space_expect(src, modes, 2, 1, "49 flits from no lease");
    env.sinks[far].mode = SINK_DEAD;
    env.scoreboard.draining[far] = 0;
    for (int i = 0; i < 7; i++) held.push_back(env.generators[src].make_directed(src, far, cls, 49, KEEP_W));
    for (int i = 0; i < 6; i++) space_send_entered(held[i], $sformatf("49-flit packet %0d at the stopped sink", i + 1));
    env.send(held[6]);
    wait_accepted(held[6], "the seventh 49-flit packet");
    wait_cycles(1000);
    if (held[6].t_last_in >= 0)
      tb_fail($sformatf("%s entered with 8 pages free at the stopped sink", held[6].describe()));
    space_expect(src, modes, 2, 1, "seven 49-flit packets at the stopped sink");
    env.sinks[far].mode = SINK_ALWAYS;
    env.scoreboard.resume(far, env.now);
    foreach (held[i]) space_wait_delivered(held[i]);
    space_wait_drained(src, far);
    wait_cycles(40);
    space_expect(src, modes, 0, 0, "the seventh after the sink ran");

    drain(5000);
    check_counters();
    check_kinds();
    apb_write(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET));
  endtask

  // DRAINED with a packet held at a stopped sink. The packet is longer than the output stage
  // reads ahead, so its last flit stays in the store, and it is acknowledged only when that
  // flit is read after the sink starts again.
  task automatic test_space_drained();
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned polls;
    bit drained;
    logic [31:0] word;
    longint start;
    longint delivered_at;
    phk_tb_frame frame;

    src = $urandom_range(NODES - 1);
    do dest = $urandom_range(NODES - 1); while (dest == src);
    cls = $urandom_range(NUM_CLASSES - 1);
    apb_write(REG_STALL_LIMIT, 0);
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    env.model.drain_interval = 1;
    for (int n = 0; n < env.nodes; n++) begin
      read_drained_word(n, 0, word);
      if (word[NODES-1:0] != '1) tb_fail($sformatf("DRAINED of node %0d reads %08h on an idle fabric", n, word));
    end

    env.sinks[dest].mode = SINK_DEAD;
    env.scoreboard.draining[dest] = 0;
    frame = env.generators[src].make_directed(src, dest, cls, 24, KEEP_W);
    env.send(frame);
    wait_accepted(frame, "the held packet");
    wait_cycles(100);
    polls = 0;
    start = env.now;
    while (env.now - start < 2000) begin
      read_drained(src, dest, drained);
      polls++;
      if (drained)
        tb_fail($sformatf("DRAINED bit %0d of node %0d reads 1 while %s is held at the stopped sink", dest, src,
                          frame.describe()));
      wait_cycles(100);
    end
    for (int n = 0; n < env.nodes; n++) begin
      read_drained_word(n, 0, word);
      if (n == int'(src) ? word[NODES-1:0] != ~(NODES'(1) << dest) : word[NODES-1:0] != '1)
        tb_fail($sformatf("DRAINED of node %0d reads %08h with one packet from %0d to %0d held", n, word, src, dest));
    end
    $display("DRAINED bit %0d of node %0d read 0 in %0d reads over 2000 cycles", dest, src, polls);

    env.sinks[dest].mode = SINK_ALWAYS;
    env.scoreboard.resume(dest, env.now);
    space_wait_delivered(frame);
    delivered_at = env.now;
    space_wait_drained(src, dest, 200);
    $display("DRAINED bit %0d of node %0d read 1 %0d cycles after the last beat", dest, src, env.now - delivered_at);
    drain(5000);
    check_counters();
    check_kinds();
    apb_write(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET));
  endtask

  // a stopped sink with the stall limit off

  localparam int unsigned STOPPED_FRAMES = 10;
  localparam int unsigned STOPPED_FLITS = 48;
  localparam int unsigned STOPPED_SETTLE = 3000;
  localparam int unsigned STOPPED_WINDOW = 8000;
  localparam int unsigned STOPPED_MARGIN = 300;

  bit stopped_loading;
  phk_tb_frame stopped_made[$];

  // Frames of 1 to 16 flits from every port but the two named, to uniform ports other than
  // itself and the stopped one, at the given load.
  task automatic stopped_load(int unsigned source, int unsigned stopped, real load);
    real credit[MAX_NODES];
    int unsigned next[MAX_NODES];
    int unsigned to;
    phk_tb_frame frame;
    foreach (credit[p]) begin
      credit[p] = 0.0;
      next[p] = $urandom_range(16, 1);
    end
    while (stopped_loading) begin
      @(posedge clk);
      for (int p = 0; p < env.nodes; p++) begin
        if (p == int'(source) || p == int'(stopped)) continue;
        credit[p] += load;
        if (credit[p] < real'(next[p])) continue;
        do to = $urandom_range(NODES - 1); while (to == p || to == stopped);
        frame = env.generators[p].make_directed(p, to, $urandom_range(NUM_CLASSES - 1), next[p], KEEP_W);
        env.send(frame);
        stopped_made.push_back(frame);
        credit[p] -= real'(next[p]);
        next[p] = $urandom_range(16, 1);
      end
    end
  endtask

  // STALL_LIMIT is 0 and the sink of one port is stopped throughout. A source sends 48-flit
  // frames (cost 12, the share) to it back to back, and nothing else goes there, so no packet
  // is acknowledged and no other source asks. The first is sent into the share and asks ahead
  // for 12. The holding then grows by the requests made whenever a send leaves less than 12
  // free: 12 after the second frame (need min(72, 62, 24) = 24) and none after the third, 0
  // after the fourth (need min(72, 38, 48) = 38, lease 74, 86 held). The fifth to seventh fit,
  // the seventh leaves 2 free with nothing left to ask (2 + 74 - 74 < 12), and the eighth waits
  // for good, holding TREADY of its port low. So 1 open, 6 ordered and exactly 3 requests, while
  // the second, third and fifth each wait only when their head is decided before the grant
  // asked for ahead of them, so 1 to 4 waits. Every other port sends to ports other than the
  // stopped one at load 0.3.
  //
  // The source and the stopped port must not slow any other pair. Every frame between the
  // others must deliver its last beat within 3H + 8 + (n - 1) + 300 cycles of its first beat
  // in, which is the zero-load figure of the frame and a queueing allowance far above what
  // load 0.3 needs, and each of those sources must have every flit it presented up to 300
  // cycles before the end of the window delivered by then, so it keeps its offered rate.
  task automatic test_space_stopped_source();
    int unsigned source;
    int unsigned stopped;
    int unsigned late;
    longint window_start;
    longint window_end;
    longint latency;
    longint limit;
    longint offered[MAX_NODES];
    longint delivered[MAX_NODES];
    logic [31:0] start_modes[4];
    logic [31:0] held[4];
    phk_tb_frame frames[$];

    if (!$value$plusargs("src=%d", source)) source = $urandom_range(NODES - 1);
    do stopped = $urandom_range(NODES - 1); while (stopped == source);
    $display("source %0d sends to the stopped port %0d", source, stopped);
    apb_write(REG_STALL_LIMIT, 0);
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    read_modes(source, start_modes);

    env.sinks[stopped].mode = SINK_DEAD;
    env.scoreboard.draining[stopped] = 0;
    for (int i = 0; i < int'(STOPPED_FRAMES); i++) begin
      frames.push_back(env.generators[source].make_directed(source, stopped, 1, STOPPED_FLITS, KEEP_W));
      env.send(frames[i]);
    end
    stopped_made.delete();
    stopped_loading = 1;
    fork
      stopped_load(source, stopped, 0.3);
    join_none

    wait_cycles(STOPPED_SETTLE);
    read_modes(source, held);
    $display("node %0d to the stopped port: %0d open, %0d ordered, %0d requests, %0d waits", source,
             held[0] - start_modes[0], held[1] - start_modes[1], held[2] - start_modes[2], held[3] - start_modes[3]);
    if (held[0] - start_modes[0] != 1 || held[1] - start_modes[1] != 6 || held[2] - start_modes[2] != 3
        || held[3] - start_modes[3] < 1 || held[3] - start_modes[3] > 4)
      tb_fail($sformatf("node %0d sent %0d open and %0d ordered with %0d requests and %0d waits, expected 1, 6, 3 and 1 to 4",
                        source, held[0] - start_modes[0], held[1] - start_modes[1], held[2] - start_modes[2], held[3] - start_modes[3]));

    // the window of the check, with the source held
    window_start = env.now;
    wait_cycles(STOPPED_WINDOW);
    window_end = env.now;
    for (int p = 0; p < env.nodes; p++) begin
      offered[p] = 0;
      delivered[p] = 0;
    end
    foreach (stopped_made[i]) begin
      if (stopped_made[i].t_present < window_start || stopped_made[i].t_present >= window_end - STOPPED_MARGIN) continue;
      offered[stopped_made[i].src] += stopped_made[i].flits;
      if (stopped_made[i].delivered && stopped_made[i].t_first_out >= 0 && stopped_made[i].t_first_out < window_end)
        delivered[stopped_made[i].src] += stopped_made[i].flits;
    end
    if (s_axis_tready[source]) tb_fail($sformatf("port %0d raised TREADY with its eighth frame unsent", source));
    late = 0;
    foreach (frames[i])
      if (i >= 8 && frames[i].t_first_in >= 0) late++;
    if (late != 0) tb_fail($sformatf("port %0d took %0d frames past the one that waits", source, late));
    for (int p = 0; p < env.nodes; p++) begin
      if (p == int'(source) || p == int'(stopped)) continue;
      $display("port %0d: %0d flits presented in the window, %0d delivered by its end", p, offered[p], delivered[p]);
      if (delivered[p] != offered[p])
        tb_fail($sformatf("port %0d delivered %0d of the %0d flits it presented during the stop", p, delivered[p],
                          offered[p]));
    end

    // the sink runs again
    stopped_loading = 0;
    env.sinks[stopped].mode = SINK_ALWAYS;
    env.scoreboard.resume(stopped, env.now);
    wait_traffic();
    drain(40000);
    foreach (stopped_made[i]) begin
      if (stopped_made[i].t_present < window_start || stopped_made[i].t_present >= window_end) continue;
      latency = stopped_made[i].t_first_out + stopped_made[i].flits - 1 - stopped_made[i].t_first_in;
      limit = 3 * stopped_made[i].hops + 8 + stopped_made[i].flits - 1 + STOPPED_MARGIN;
      if (latency > limit)
        tb_fail($sformatf("%s took %0d cycles to its last beat during the stop, limit %0d", stopped_made[i].describe(),
                          latency, limit));
    end
    foreach (frames[i]) if (!frames[i].delivered) tb_fail($sformatf("%s was not delivered", frames[i].describe()));
    report_traffic("space_stopped_source");
    check_counters();
    check_kinds();
    apb_write(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET));
  endtask

  // Every other port sends 288-flit frames to one port, in class 1. A packet of 288 flits
  // costs 72 pages, 60 past the share, and the pool of 74 holds one such lease, so the port
  // carries one of them at a time. A source whose packet is in the store holds no free lease
  // and cannot ask for its next one (0 + 74 - 60 < 72). Its acknowledgement carries wanted,
  // because the chosen request of another source does not fit, so the source returns its 60
  // pages at once, and the grant goes to the chosen source, whose head has waited since its
  // request. Between the last beat of one frame and the first of the next come that
  // acknowledgement, the return, the grant and the head's trip of 3H + 7 cycles, less the 5
  // beats the output stage holds, so a gap under 6 cycles means that two of them held space at
  // the port at once. The three messages cross at most 6 hops each on an acknowledgement mesh
  // that carries little else, which leaves a gap of a few tens of cycles, 0.85 flit per cycle
  // or more. The floor of 0.70 allows 123 cycles a gap. A source that kept its lease until
  // the port had been idle for 128 cycles would stay below 288 / 416 = 0.69, and one that kept
  // it for good would stop the port.
  task automatic test_space_hotspot();
    int unsigned hot;
    int unsigned frames_each;
    int unsigned min_permille;
    longint gap;
    longint gap_min;
    longint gap_sum;
    longint first;
    longint last;
    longint flits;
    real rate;
    phk_tb_observed seen;
    phk_tb_observed previous;

    if (!$value$plusargs("hot=%d", hot)) hot = $urandom_range(NODES - 1);
    if (!$value$plusargs("frames=%d", frames_each)) frames_each = 4;
    if (!$value$plusargs("min_permille=%d", min_permille)) min_permille = 700;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    env.monitors[hot].keep_log = 1;
    env.monitors[hot].log.delete();
    for (int i = 0; i < int'(frames_each); i++)
      for (int p = 0; p < env.nodes; p++)
        if (p != int'(hot)) env.send(env.generators[p].make_directed(p, hot, 1, MAX_FLITS, KEEP_W));
    wait_traffic();
    drain(400000);

    if (env.monitors[hot].log.size() != frames_each * (NODES - 1))
      tb_fail($sformatf("port %0d delivered %0d frames, %0d were sent", hot, env.monitors[hot].log.size(),
                        frames_each * (NODES - 1)));
    gap_min = -1;
    gap_sum = 0;
    flits = 0;
    previous = null;
    foreach (env.monitors[hot].log[i]) begin
      seen = env.monitors[hot].log[i];
      flits += seen.data.size();
      if (previous != null) begin
        gap = seen.t_first - previous.t_last - 1;
        gap_sum += gap;
        if (gap_min < 0 || gap < gap_min) gap_min = gap;
        if (gap < 6)
          tb_fail($sformatf("frame from %0d started %0d cycles after the frame from %0d at port %0d", seen.src(), gap,
                            previous.src(), hot));
      end
      previous = seen;
    end
    first = env.monitors[hot].log[0].t_first;
    last = env.monitors[hot].log[env.monitors[hot].log.size() - 1].t_last;
    rate = real'(flits) / real'(last - first + 1);
    $display("hot port %0d: %0d frames of %0d flits, %.3f flit/cycle against at most %.3f the pool allows, gaps %0d cycles at least, %0d on average",
             hot, env.monitors[hot].log.size(), MAX_FLITS, rate, real'(MAX_FLITS) / real'(MAX_FLITS + 6), gap_min,
             gap_sum / (env.monitors[hot].log.size() - 1));
    report_traffic("space_hotspot");
    check_counters();
    check_kinds();
    if (rate * 1000.0 < real'(min_permille))
      tb_fail($sformatf("hot port %0d carried %.3f flit/cycle, below %.3f", hot, rate, real'(min_permille) / 1000.0));
  endtask

  // Class weights 4, 4, 4 and 0 at a hot spot of 288-flit frames. The pool grants one such
  // lease at a time, and a class of weight 0 is chosen only when no class of nonzero weight has
  // a request pending. A class 1 source asks for its next packet only when the acknowledgement
  // of its previous one comes back (no grant could cover it before), right after it returns
  // its lease, and that return is what lets the chosen request be granted. At each choice the
  // sources pending in class 1 are therefore all but the one just granted and the one whose
  // return made the grant, two of the four while each still has two frames to send and the
  // last one left at the choice before the last class 1 grant. The class 3 sources start 400
  // cycles later, so every class 1 frame must leave the port before the first class 3 frame.
  task automatic test_space_weights();
    int unsigned hot;
    int unsigned frames_each;
    int unsigned heavy[$];
    int unsigned light[$];
    int unsigned avoid[$];
    int last_heavy;
    int first_light;
    phk_tb_observed seen;

    if (!$value$plusargs("hot=%d", hot)) hot = $urandom_range(NODES - 1);
    if (!$value$plusargs("frames=%d", frames_each)) frames_each = 3;
    avoid = '{hot};
    for (int i = 0; i < 6; i++) begin
      if (i < 4) heavy.push_back(other_node(avoid));
      else light.push_back(other_node(avoid));
      avoid.push_back(i < 4 ? heavy[$] : light[$]);
    end
    $display("hot port %0d, class 1 from %p, class 3 from %p", hot, heavy, light);
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    apb_write(REG_CLASS_WEIGHT, {8'd0, WEIGHT_RESET, WEIGHT_RESET, WEIGHT_RESET});
    env.monitors[hot].keep_log = 1;
    env.monitors[hot].log.delete();

    for (int i = 0; i < int'(frames_each); i++)
      foreach (heavy[k]) env.send(env.generators[heavy[k]].make_directed(heavy[k], hot, 1, MAX_FLITS, KEEP_W));
    wait_cycles(400);
    for (int i = 0; i < int'(frames_each); i++)
      foreach (light[k]) env.send(env.generators[light[k]].make_directed(light[k], hot, 3, MAX_FLITS, KEEP_W));
    wait_traffic();
    drain(400000);

    last_heavy = -1;
    first_light = -1;
    foreach (env.monitors[hot].log[i]) begin
      seen = env.monitors[hot].log[i];
      $display("frame %0d at port %0d: source %0d class %0d, beats %0d to %0d", i, hot, seen.src(), seen.cls(),
               seen.t_first, seen.t_last);
      if (seen.cls() == 1) last_heavy = i;
      if (seen.cls() == 3 && first_light < 0) first_light = i;
    end
    if (env.monitors[hot].log.size() != frames_each * 6)
      tb_fail($sformatf("port %0d delivered %0d frames, %0d were sent", hot, env.monitors[hot].log.size(),
                        frames_each * 6));
    if (first_light < last_heavy)
      tb_fail($sformatf("a class 3 frame of weight 0 left port %0d as frame %0d, before the last class 1 frame %0d",
                        hot, first_light, last_heavy));
    apb_write(REG_CLASS_WEIGHT, {4{WEIGHT_RESET}});
    report_traffic("space_weights");
    check_counters();
    check_kinds();
  endtask

  // recall of a lease that nobody uses

  // The specification gives no figure for the time M of a message on the acknowledgement mesh,
  // so an idle mesh is allowed four cycles a hop and 16 cycles of queues.
  function automatic longint space_idle_message();
    return 4 * longint'(MESH_X + MESH_Y - 2) + 16;
  endfunction

  // Port 1 sends two 100-flit frames (25 pages) to port 0 back to back and then nothing more.
  // The first waits, asks for 13 and, once sent, asks ahead for 25, so port 1 keeps a lease of
  // 38 there, or of 74 when the second also asks ahead before the first is acknowledged.
  // Either way the pool of port 0 keeps at most 36 free pages, with nothing of port 1 in the
  // store. 2,000 cycles later port 2 sends a 288-flit frame to port 0 and asks for 60. Port 1
  // has nothing to be acknowledged, so only the RECALL of port 0 can bring its lease back.
  //
  // Steps 2 to 5 of the wait at admission, with no packet at port 0 when the request is chosen:
  // the request arrives within M, is chosen at once, the RECALLs are sent within 2 * NODES,
  // the return and grant follow within M + 4 of their arrival, the grant reaches port 2
  // within M and the head is sent within 4 more, so A <= 2 * NODES + 4M + 8. The rest of the
  // packet's trip is held to the progress bound of the specification with nothing ahead.
  task automatic test_recall_pool();
    int unsigned holder;
    int unsigned asker;
    int unsigned port;
    longint wait_limit;
    longint limit;
    longint done_at;
    logic [31:0] earlier[4];
    phk_tb_frame frame;

    holder = 1;
    asker = 2;
    port = 0;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    read_modes(asker, earlier);

    env.send(env.generators[holder].make_directed(holder, port, 1, 100, KEEP_W));
    env.send(env.generators[holder].make_directed(holder, port, 1, 100, KEEP_W));
    wait_traffic();
    drain(5000);
    space_wait_drained(holder, port);
    wait_cycles(2000);

    frame = env.generators[asker].make_directed(asker, port, 1, MAX_FLITS, KEEP_W);
    env.send(frame);
    wait_accepted(frame, "the 288-flit frame");
    wait_limit = 2 * longint'(NODES) + 4 * space_idle_message() + 8;
    limit = frame.t_first_in + wait_limit + env.model.progress_bound(frame, 0);
    while (!frame.resolved) begin
      @(posedge clk);
      if (env.now > limit)
        tb_fail($sformatf("%s not delivered by cycle %0d, %0d cycles after its first beat, so the idle lease of port %0d was not recalled",
                          frame.describe(), limit, limit - frame.t_first_in, holder));
    end
    done_at = env.now;
    if (!frame.delivered) tb_fail($sformatf("%s was not delivered", frame.describe()));
    $display("288-flit frame from %0d to %0d: first beat in at %0d, last beat out %0d cycles later, bound %0d",
             asker, port, frame.t_first_in, done_at - frame.t_first_in, limit - frame.t_first_in);
    drain(5000);
    space_expect(asker, earlier, 1, 1, "288 flits against the lease held at the port");
    check_counters();
    check_kinds();
  endtask

  // grants beside a stream of acknowledgements

  localparam int unsigned GRANT_STREAM_CYCLES = 36000;
  localparam int unsigned GRANT_LATE_AT = 5000;
  localparam int unsigned GRANT_LATE_FIRST = 300;

  // Ports 1 to 4 and 6 to 15 send 1-flit class 1 frames back to back to port 0, whose sink is
  // always ready, so port 0 delivers a packet and queues an acknowledgement in nearly every
  // cycle. At cycle 5,000 port 5 hands a 64-flit class 1 frame to its driver. It costs 16 pages
  // against a share of 12 and asks for 12.
  //
  // Its request is chosen after at most 15 choices of class 1, and each chosen request is
  // granted once the packets that held pages at port 0 at its choice, at most 128 of one flit,
  // have been delivered at one a cycle, the RECALLs sent (2 * NODES) and four messages have
  // crossed the mesh. A message waits behind at most 128 acknowledgements at port 0, each of
  // which waits at most a cycle for the grant unit, and crosses at most 6 hops, here allowed
  // four cycles each. The frame then waits behind at most 128 packets in the store. That gives
  // about 23,000 cycles. An egress that sends every queued acknowledgement ahead of a grant
  // holds the grant until the streams stop, 31,000 cycles after the frame, and the frame's
  // delay is printed beside the 600 cycles of the review.
  task automatic test_grant_beside_acks();
    int unsigned port;
    int unsigned late_src;
    longint start;
    longint handed;
    longint message;
    longint per_choice;
    longint limit;
    longint done_at;
    phk_tb_frame frame;

    port = 0;
    late_src = 5;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    message = 2 * longint'(DESCRIPTORS) + 2 * NODES + 4 * longint'(MESH_X + MESH_Y - 2);
    per_choice = longint'(DESCRIPTORS) + 2 * NODES + 4 * message + 8;
    frame = null;
    done_at = -1;

    start = env.now;
    while (env.now - start < GRANT_STREAM_CYCLES) begin
      @(posedge clk);
      for (int p = 0; p < env.nodes; p++)
        if (p != int'(port) && p != int'(late_src) && env.drivers[p].pending.size() < 2)
          env.send(env.generators[p].make_directed(p, port, 1, 1, KEEP_W));
      if (frame == null && env.now - start >= GRANT_LATE_AT) begin
        frame = env.generators[late_src].make_directed(late_src, port, 1, 64, KEEP_W);
        env.send(frame);
        handed = env.now;
        limit = handed + NODES * per_choice + DESCRIPTORS + frame.flits + 3 * frame.hops + 8;
      end
      if (frame != null && frame.t_first_in < 0 && env.now - handed > GRANT_LATE_FIRST)
        tb_fail($sformatf("port %0d did not take the first beat of %s within %0d cycles", late_src, frame.describe(),
                          GRANT_LATE_FIRST));
      if (frame != null && done_at < 0 && frame.resolved) done_at = env.now;
      if (frame != null && done_at < 0 && env.now > limit)
        tb_fail($sformatf("%s not delivered %0d cycles after it was handed to the driver", frame.describe(),
                          env.now - handed));
    end
    wait_traffic();
    drain(40000);
    if (!frame.delivered) tb_fail($sformatf("%s was not delivered", frame.describe()));
    if (done_at < 0) done_at = env.now;
    $display("64-flit frame from %0d to %0d: first beat taken %0d cycles and delivered %0d cycles after it was handed over (review figure 600, limit %0d)",
             late_src, port, frame.t_first_in - handed, done_at - handed, limit - handed);
    report_traffic("grant_beside_acks");
    check_counters();
    check_kinds();
  endtask

  // a stopped sink whose pool is held by packets in its store

  localparam int unsigned POOL_STOP_UNTIL = 30000;
  localparam int unsigned POOL_TICK = 100;

  // STALL_LIMIT is 0 and the sink of port 0 is stopped. Port 1 sends a 288-flit frame (need 60,
  // granted, 14 left in the pool) and a 56-flit frame (14 pages, asks for min(72, 14, 72) = 14,
  // granted), so every pool page of port 0 is held by a packet in its store. Two 288-flit frames
  // would not do it under these rules: the second makes no request, because no grant could
  // cover it, and leaves 14 pages free. Port 2 has never sent to port 0 and sends a 60-flit
  // frame (15 pages) there, which asks for 12 and is never granted, and then 1-flit frames to
  // port 3, which wait behind it. Port 6 sends a 1-flit frame to port 7 every 100 cycles.
  // Until cycle 30,000 every frame from 6 to 7 must be delivered within 3H + 8 + 100 cycles of
  // being handed to its driver and port 2 must not take its first frame to port 3. STALL_LIMIT
  // is then written to 4096, port 0 must count its stall within 4,200 cycles, and every frame
  // from 2 to 3 must be delivered once and in order.
  task automatic test_stopped_sink_pool();
    int unsigned stopped;
    int unsigned holder;
    int unsigned blocked;
    int unsigned blocked_to;
    int unsigned ticker;
    int unsigned ticker_to;
    longint start;
    longint handed;
    longint written;
    logic [31:0] stalls;
    phk_tb_frame frame;
    phk_tb_frame first;
    phk_tb_frame ticks[$];
    longint ticked_at[$];
    phk_tb_frame behind[$];

    stopped = 0;
    holder = 1;
    blocked = 2;
    blocked_to = 3;
    ticker = 6;
    ticker_to = 7;
    apb_write(REG_STALL_LIMIT, 0);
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
    start = env.now;

    // the pool held by port 1
    frame = env.generators[holder].make_directed(holder, stopped, 1, MAX_FLITS, KEEP_W);
    space_send_entered(frame, "the 288-flit frame of port 1");
    frame = env.generators[holder].make_directed(holder, stopped, 1, 56, KEEP_W);
    space_send_entered(frame, "the 56-flit frame of port 1");

    // port 2 behind its first frame to the stopped port
    first = env.generators[blocked].make_directed(blocked, stopped, 1, 60, KEEP_W);
    env.send(first);
    for (int i = 0; i < 20; i++) begin
      behind.push_back(env.generators[blocked].make_directed(blocked, blocked_to, 1, 1, KEEP_W));
      env.send(behind[i]);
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
      if (behind[0].t_first_in >= 0)
        tb_fail($sformatf("port %0d took %s while its head to the stopped port waited", blocked, behind[0].describe()));
      @(posedge clk);
    end
    if (first.t_first_in < 0) tb_fail($sformatf("port %0d never took the first beat of %s", blocked, first.describe()));
    $display("%0d frames from %0d to %0d delivered in time with port %0d stopped, port %0d held", ticks.size(), ticker,
             ticker_to, stopped, blocked);

    // discard lets port 2 go on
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
    foreach (behind[i]) space_wait_delivered(behind[i]);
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
    report_traffic("stopped_sink_pool");
    check_counters();
    check_kinds();
    read_counter_check_stall(stopped);
  endtask
