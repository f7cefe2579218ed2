  // Resets of one edge in mid-traffic, each one cycle further into a counter read than the
  // last, so that across the rounds the reset meets the read at every step of its way
  // through the register block and the tile. Traffic and counters are checked after each.
  task automatic test_reset_edge_read();
    phk_tb_apb_request request;
    int unsigned rounds;
    int unsigned node;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    for (int unsigned round = 0; round < rounds; round++) begin
      setup_random(40);
      wait_cycles(300 + $urandom_range(300));

      // read in flight, traffic in the mesh
      for (int p = 0; p < env.nodes; p++) env.auto_frames[p] = 0;
      node = $urandom_range(env.nodes - 1);
      request = new(0, counter_addr(node, $urandom_range(NUM_COUNTERS - 1)));
      env.apb.pending.push_back(request);
      do @(posedge clk); while (env.apb.current != request);
      wait_cycles(round);
      env.request_reset(1);
      do @(posedge clk); while (!env.in_reset);
      for (int p = 0; p < env.nodes; p++) env.drivers[p].pending.delete();
      wait_reset_done();
      if (env.reset_low_edges != 1)
        tb_fail($sformatf("round %0d: rst_n was low for %0d edges, expected 1", round,
                          env.reset_low_edges));
      $display("round %0d: one-edge reset %0d cycles into a read of node %0d, read %0s", round,
               round, node, request.aborted ? "cut" : "completed");

      // traffic and counters from the reset on
      setup_random(20);
      wait_traffic();
      drain(20000);
      check_counters();
      check_kinds();
    end
    report_traffic("after the last reset");
  endtask
