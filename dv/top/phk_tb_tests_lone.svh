  // one source alone in the fabric

  import "DPI-C" function void phk_admit_ack_keep(input int keep);
  import "DPI-C" function int phk_admit_ack_next(
    output int node,
    output int seen_time,
    output int acker,
    output int cls,
    output int mode
  );

  typedef struct {
    int unsigned dest;
    int unsigned cls;
    int unsigned flits;
  } lone_plan_t;

  function automatic int unsigned lone_other(int unsigned src, int unsigned avoid = MAX_NODES);
    int unsigned dest;
    do dest = $urandom_range(env.nodes - 1); while (dest == src || dest == avoid);
    return dest;
  endfunction

  function automatic void lone_add(ref lone_plan_t plan[$], input int unsigned dest, input int unsigned cls,
                                   input int unsigned flits);
    lone_plan_t entry;
    entry.dest = dest;
    entry.cls = cls;
    entry.flits = flits;
    plan.push_back(entry);
  endfunction

  // Bursts of four frames of 1 to 8 flits, the burst flows taken in turn.
  function automatic void lone_bursts(ref lone_plan_t plan[$], input int unsigned dests[2],
                                      input int unsigned classes[2], input int unsigned flits);
    int unsigned total;
    int unsigned burst;
    total = 0;
    burst = 0;
    while (total < flits) begin
      for (int i = 0; i < 4; i++) begin
        lone_add(plan, dests[burst % 2], classes[burst % 2], $urandom_range(8, 1));
        total += plan[$].flits;
      end
      burst++;
    end
  endfunction

  // The frames of the plan are queued at once and sent back to back. The rate of a phase runs
  // from the end of the phase before, or the first beat, to the last beat of the phase.
  task automatic lone_run(string name, int unsigned src, lone_plan_t plan[$], int unsigned ends[$],
                          int unsigned min_rate, inout int unsigned failures);
    phk_tb_frame frames[$];
    phk_tb_frame frame;
    logic [31:0] earlier[4];
    logic [31:0] later[4];
    longint start;
    longint from;
    longint flits;
    int unsigned first_frame;
    real rate;

    read_modes(src, earlier);
    foreach (plan[i]) begin
      frame = env.generators[src].make_directed(src, plan[i].dest, plan[i].cls, plan[i].flits, KEEP_W);
      frames.push_back(frame);
      env.send(frame);
    end
    start = env.now;
    while (frames[$].t_last_in < 0) begin
      @(posedge clk);
      if (env.now - start > 200000) tb_fail($sformatf("lone source %s did not finish", name));
    end
    drain(20000);
    read_modes(src, later);

    first_frame = 0;
    from = frames[0].t_first_in;
    foreach (ends[p]) begin
      flits = 0;
      for (int unsigned i = first_frame; i <= ends[p]; i++) flits += frames[i].flits;
      rate = real'(flits) / real'(frames[ends[p]].t_last_in - from + 1);
      $display("lone source %0d, %s, phase %0d: %0d flits in %0d cycles, %.3f flit per cycle", src, name, p,
               flits, frames[ends[p]].t_last_in - from + 1, rate);
      if (rate * 100.0 < real'(min_rate)) begin
        $display("lone source %0d, %s, phase %0d below %0d%%", src, name, p, min_rate);
        failures++;
      end
      first_frame = ends[p] + 1;
      from = frames[ends[p]].t_last_in + 1;
    end
    $display("lone source %0d, %s: %0d open, %0d ordered, %0d reserved, %0d waits", src, name,
             later[0] - earlier[0], later[1] - earlier[1], later[2] - earlier[2], later[3] - earlier[3]);
  endtask

  task automatic test_lone_source();
    int unsigned src;
    int unsigned min_rate;
    int unsigned failures;
    int unsigned dests[2];
    int unsigned classes[2];
    lone_plan_t plan[$];
    int unsigned ends[$];

    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 90;
    src = $urandom_range(env.nodes - 1);
    env.model.drain_interval = 1;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    failures = 0;

    // 1200 flits each of 1-, 2- and 4-flit frames to uniform destinations, class 1
    plan.delete();
    ends.delete();
    for (int size = 1; size <= 4; size *= 2) begin
      for (int i = 0; i < 1200 / size; i++) lone_add(plan, lone_other(src), 1, size);
      ends.push_back(plan.size() - 1);
    end
    lone_run("uniform destinations", src, plan, ends, min_rate, failures);

    // 1-flit frames to its own port, a random class per frame
    plan.delete();
    for (int i = 0; i < 1200; i++) lone_add(plan, src, $urandom_range(NUM_CLASSES - 1), 1);
    ends = '{plan.size() - 1};
    lone_run("own port", src, plan, ends, min_rate, failures);

    // bursts alternating two classes to one port, then two ports in one class, then one flow
    dests[0] = lone_other(src);
    dests[1] = dests[0];
    classes = '{1, 2};
    plan.delete();
    lone_bursts(plan, dests, classes, 1200);
    ends = '{plan.size() - 1};
    lone_run("bursts in two classes to one port", src, plan, ends, min_rate, failures);

    dests[1] = lone_other(src, dests[0]);
    classes = '{1, 1};
    plan.delete();
    lone_bursts(plan, dests, classes, 1200);
    ends = '{plan.size() - 1};
    lone_run("bursts to two ports in one class", src, plan, ends, min_rate, failures);

    dests[1] = dests[0];
    plan.delete();
    lone_bursts(plan, dests, classes, 1200);
    ends = '{plan.size() - 1};
    lone_run("bursts in one flow", src, plan, ends, min_rate, failures);

    check_counters();
    check_kinds();
    if (failures != 0) tb_fail($sformatf("%0d phases of the lone source below %0d%% of the port", failures, min_rate));
  endtask

  // At zero load every second packet of a flow follows the acknowledgement of the first within
  // the idle period, so it is sent ordered and must be as fast as an open one.
  task automatic test_latency_ordered();
    int unsigned sources[$];
    int unsigned failures;
    int unsigned cls;
    int node;
    int send_time;
    int vc;
    int birth;
    int src;
    int dest;
    int head_cls;
    int seq;
    int len;
    int mode;
    int head_mode;
    int acker;
    int seen_time;
    int sent_at;
    int ack_at;
    int unsigned trip;
    int unsigned trip_low[int];
    int unsigned trip_high[int];
    int unsigned modes[int];
    longint latency;
    longint start;
    longint worst;
    phk_tb_frame leader;
    phk_tb_frame follower;

    if (NODES <= 16) for (int s = 0; s < env.nodes; s++) sources.push_back(s);
    else sources = '{0, NODES - 1, MESH_X - 1, NODES - MESH_X};
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    env.model.drain_interval = 1;
    phk_admit_head_clear();
    phk_admit_ack_keep(1);
    failures = 0;
    worst = -1000;
    foreach (sources[i]) begin
      for (int d = 0; d < env.nodes; d++) begin
        cls = (sources[i] + d) % NUM_CLASSES;
        leader = env.generators[sources[i]].make_directed(sources[i], d, cls, $urandom_range(4, 1), KEEP_W);
        env.send(leader);

        // the round trip of the first packet, from its head on the local link to its acknowledgement
        sent_at = -1;
        ack_at = -1;
        start = env.now;
        while (sent_at < 0 || ack_at < 0) begin
          @(posedge clk);
          if (env.now - start > 2000) tb_fail($sformatf("%s not acknowledged at zero load", leader.describe()));
          while (phk_admit_head_next(node, send_time, vc, birth, src, dest, head_cls, seq, len, head_mode) != 0)
            if (src == int'(sources[i]) && dest == d && head_cls == int'(cls)) sent_at = send_time;
          while (phk_admit_ack_next(node, seen_time, acker, head_cls, head_mode) != 0)
            if (node == int'(sources[i]) && acker == d && head_cls == int'(cls)) ack_at = seen_time;
        end
        trip = (ack_at - sent_at + 65536) % 65536;

        wait_cycles(4);
        follower = env.generators[sources[i]].make_directed(sources[i], d, cls, $urandom_range(4, 1), KEEP_W);
        env.send(follower);
        mode = -1;
        start = env.now;
        while (!follower.resolved || follower.t_first_out < 0 || mode < 0) begin
          @(posedge clk);
          if (env.now - start > 2000) tb_fail($sformatf("%s not delivered at zero load", follower.describe()));
          while (phk_admit_head_next(node, send_time, vc, birth, src, dest, head_cls, seq, len, head_mode) != 0)
            if (src == int'(sources[i]) && dest == d && head_cls == int'(cls)) mode = head_mode;
        end
        while (phk_admit_ack_next(node, seen_time, acker, head_cls, head_mode) != 0);
        wait_cycles(4);

        if (!trip_low.exists(follower.hops)) begin
          trip_low[follower.hops] = trip;
          trip_high[follower.hops] = trip;
          modes[follower.hops] = 0;
        end
        if (trip < trip_low[follower.hops]) trip_low[follower.hops] = trip;
        if (trip > trip_high[follower.hops]) trip_high[follower.hops] = trip;
        if (mode == int'(MODE_ORDERED)) modes[follower.hops]++;
        else begin
          failures++;
          $display("%s sent in mode %0d after an acknowledgement %0d cycles after its predecessor", follower.describe(),
                   mode, trip);
        end
        latency = follower.t_first_out - follower.t_first_in;
        if (latency - longint'(3 * follower.hops) > worst) worst = latency - longint'(3 * follower.hops);
        if (latency > 3 * follower.hops + 8) begin
          failures++;
          $display("ordered latency %0d -> %0d: %0d cycles over %0d hops", sources[i], d, latency, follower.hops);
        end
      end
    end
    phk_admit_ack_keep(0);
    $display("hops  round trip  ordered");
    foreach (trip_low[h]) $display("%4d  %4d to %4d  %7d", h, trip_low[h], trip_high[h], modes[h]);
    drain(5000);
    check_counters();
    $display("zero-load latency of ordered heads, %0dx%0d: at most 3H + %0d", MESH_X, MESH_Y, worst);
    if (failures > 0) tb_fail($sformatf("%0d follower packets not ordered or above the zero-load latency limit", failures));
  endtask
