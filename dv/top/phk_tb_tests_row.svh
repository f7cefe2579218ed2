  // a stopped sink in one mesh row

  localparam int unsigned ROW_STOP_AT = 2500;
  localparam int unsigned ROW_WARMUP = 500;
  localparam int unsigned ROW_STALL_LIMIT = 4096;

  // Largest gap between deliveries in [from, to), counting from the window's start and to its
  // end, so a window without a delivery gives its whole length.
  function automatic longint row_gap(const ref longint times[$], input longint from, input longint to);
    longint previous;
    longint gap;
    previous = from;
    gap = 0;
    foreach (times[i]) begin
      if (times[i] < from || times[i] >= to) continue;
      if (times[i] - previous > gap) gap = times[i] - previous;
      previous = times[i];
    end
    if (to - previous > gap) gap = to - previous;
    return gap;
  endfunction

  function automatic real row_rate(const ref longint times[$], const ref int unsigned flits[$], input longint from,
                                   input longint to);
    longint total;
    total = 0;
    foreach (times[i]) if (times[i] >= from && times[i] < to) total += flits[i];
    return real'(total) / real'(to - from);
  endfunction

  // Ports A, B, C and D at x = 0 to 3 of one row. A sends 20-flit class 1 frames back to back
  // to D, and B sends class 1 frames of 1 to 8 flits at load 0.5 to C. After 2,500 cycles the
  // sink of D holds TREADY low until D enters discard. Frames from B to C must keep their
  // gaps and rate through the stall. B presents a frame at most every 16 cycles, and before
  // the stall each head can also wait on the link from B to C behind A's packets of 20 flits,
  // so the largest gap during the stall may exceed the one before by two such packets, and
  // the rate may fall by a tenth for the frame lengths drawn in each window.
  task automatic test_stopped_sink_row();
    int unsigned row;
    int unsigned port_a;
    int unsigned port_b;
    int unsigned port_c;
    int unsigned port_d;
    longint start;
    longint stop_at;
    longint discard_at;
    longint gap_before;
    longint gap_during;
    real rate_before;
    real rate_during;
    longint times[$];
    int unsigned flits[$];
    phk_tb_observed seen;

    if (!$value$plusargs("row=%d", row)) row = $urandom_range(MESH_Y - 1);
    port_a = row * MESH_X;
    port_b = port_a + 1;
    port_c = port_a + 2;
    port_d = port_a + 3;
    $display("row %0d: A %0d sends to D %0d, B %0d sends to C %0d", row, port_a, port_d, port_b, port_c);
    apb_write(REG_STALL_LIMIT, ROW_STALL_LIMIT);
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    env.monitors[port_c].keep_log = 1;
    env.monitors[port_c].log.delete();
    env.generators[port_a].fast = 1;
    env.generators[port_a].hot_dest = port_d;
    env.generators[port_a].fixed_class = 1;
    env.generators[port_a].min_flits = 20;
    env.generators[port_a].max_flits = 20;
    env.generators[port_a].full_beats = 1;
    env.auto_frames[port_a] = 1000000;
    load_setup(port_b, 0.5, 1, 8, port_c, 1);
    start = env.now;

    // D stops, and stays stopped until it enters discard
    wait_cycles(ROW_STOP_AT);
    stop_at = env.now;
    env.model.discard_seen = 1;
    env.model.kind(ERR_STALL, 1);
    env.model.kind(ERR_ERROR_DELIVERY, 0);
    env.model.kind(ERR_EGRESS_DROP, 0);
    env.start_dead(port_d);
    env.scoreboard.release_port(port_d);
    env.scoreboard.free_dest[port_d] = 1;
    while (env.model.stall_events == 0) begin
      @(posedge clk);
      if (env.now - stop_at > 2 * ROW_STALL_LIMIT) tb_fail($sformatf("port %0d never entered discard", port_d));
    end
    discard_at = env.now;
    $display("sink %0d stopped at cycle %0d, discard from cycle %0d", port_d, stop_at, discard_at);
    wait_cycles(1000);

    // D drains again
    env.sinks[port_d].mode = SINK_ALWAYS;
    start = env.now;
    while (!env.scoreboard.dead_rule_seen) begin
      @(posedge clk);
      if (env.now - start > 5000) tb_fail("the held frame never ended after TREADY returned");
    end
    wait_cycles(200);
    env.scoreboard.free_dest[port_d] = 0;
    env.scoreboard.draining[port_d] = 1;
    env.dead_port = -1;
    env.auto_frames[port_a] = 0;
    load_stop_all();
    wait_traffic();
    drain();

    foreach (env.monitors[port_c].log[i]) begin
      seen = env.monitors[port_c].log[i];
      if (seen.src() != port_b) continue;
      times.push_back(seen.t_last);
      flits.push_back(seen.data.size());
    end
    gap_before = row_gap(times, stop_at - (ROW_STOP_AT - ROW_WARMUP), stop_at);
    rate_before = row_rate(times, flits, stop_at - (ROW_STOP_AT - ROW_WARMUP), stop_at);
    gap_during = row_gap(times, stop_at, discard_at);
    rate_during = row_rate(times, flits, stop_at, discard_at);
    $display("frames from %0d at %0d: before the stall largest gap %0d cycles, %.3f flit/cycle; during it %0d cycles, %.3f flit/cycle",
             port_b, port_c, gap_before, rate_before, gap_during, rate_during);
    report_traffic("stopped sink in a row");
    check_counters();
    check_kinds();
    read_counter_check_stall(port_d);
    if (gap_during > gap_before + 40 || rate_during < 0.9 * rate_before)
      tb_fail($sformatf("frames from %0d to %0d while sink %0d stopped: largest gap %0d cycles against %0d before, %.3f flit/cycle against %.3f",
                        port_b, port_c, port_d, gap_during, gap_before, rate_during, rate_before));
  endtask
