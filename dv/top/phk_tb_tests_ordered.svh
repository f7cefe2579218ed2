  import "DPI-C" function void phk_admit_ack_keep(input int keep);
  import "DPI-C" function int phk_admit_ack_next(
    output int node,
    output int seen_time,
    output int acker,
    output int cls,
    output int mode
  );

  // A follower presented right behind its leader finds the leader outstanding, so it is sent
  // ordered, and with the leader a few flits ahead on its path it must be as fast as an open
  // head at zero load. Both fit the standing share at another port. At the own port the share
  // is 2 pages, one packet, so the follower there waits for a grant and is left out of the
  // latency figure.
  task automatic test_latency_ordered();
    int unsigned sources[$];
    int unsigned failures;
    int unsigned cls;
    int unsigned ordered[int];
    logic [31:0] start_modes[4];
    logic [31:0] end_modes[4];
    longint latency;
    longint start;
    longint worst;
    phk_tb_frame leader;
    phk_tb_frame follower;

    if (NODES <= 16) for (int s = 0; s < env.nodes; s++) sources.push_back(s);
    else sources = '{0, NODES - 1, MESH_X - 1, NODES - MESH_X};
    for (int p = 0; p < env.nodes; p++) begin
      env.sinks[p].mode = SINK_ALWAYS;
      env.drivers[p].idle_pct = 0;
    end
    env.model.drain_interval = 1;
    failures = 0;
    worst = -1000;
    foreach (sources[i]) begin
      for (int d = 0; d < env.nodes; d++) begin
        if (d == int'(sources[i])) continue;
        cls = (sources[i] + d) % NUM_CLASSES;
        read_modes(sources[i], start_modes);
        leader = env.generators[sources[i]].make_directed(sources[i], d, cls, $urandom_range(4, 1), KEEP_W);
        follower = env.generators[sources[i]].make_directed(sources[i], d, cls, $urandom_range(4, 1), KEEP_W);
        env.send(leader);
        env.send(follower);
        start = env.now;
        while (!follower.resolved || follower.t_first_out < 0) begin
          @(posedge clk);
          if (env.now - start > 2000) tb_fail($sformatf("%s not delivered at zero load", follower.describe()));
        end
        wait_cycles(100);
        read_modes(sources[i], end_modes);

        if (!ordered.exists(follower.hops)) ordered[follower.hops] = 0;
        if (end_modes[0] - start_modes[0] == 1 && end_modes[1] - start_modes[1] == 1 && end_modes[2] == start_modes[2] && end_modes[3] == start_modes[3]) begin
          ordered[follower.hops]++;
        end else begin
          failures++;
          $display("%s behind its leader: %0d sent open, %0d ordered, %0d requests, %0d waits, expected one open and one ordered",
                   follower.describe(), end_modes[0] - start_modes[0], end_modes[1] - start_modes[1], end_modes[2] - start_modes[2],
                   end_modes[3] - start_modes[3]);
        end
        latency = follower.t_first_out - follower.t_first_in;
        if (latency - longint'(3 * follower.hops) > worst) worst = latency - longint'(3 * follower.hops);
        if (latency > 3 * follower.hops + 8) begin
          failures++;
          $display("ordered latency %0d -> %0d: %0d cycles over %0d hops", sources[i], d, latency, follower.hops);
        end
      end
    end
    $display("hops  ordered followers");
    foreach (ordered[h]) $display("%4d  %17d", h, ordered[h]);
    drain(5000);
    check_counters();
    $display("zero-load latency of ordered heads, %0dx%0d: at most 3H + %0d", MESH_X, MESH_Y, worst);
    if (failures > 0) tb_fail($sformatf("%0d follower packets not ordered or above the zero-load latency limit", failures));
  endtask
