  import "DPI-C" function void phk_admit_ack_keep(input int keep);
  import "DPI-C" function int phk_admit_ack_next(
    output int node,
    output int seen_time,
    output int acker,
    output int cls,
    output int mode
  );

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
