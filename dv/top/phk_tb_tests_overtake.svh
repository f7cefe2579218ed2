  // reserved overtake across discard

  bit overtake_flooding;

  initial overtake_flooding = 0;

  // Short class 1 packets from two sources in one column keep the north output of the middle
  // router requested every cycle. With class 3 at weight 0 a class 3 head waiting there is not
  // served until the flood stops or the weight returns.
  task automatic overtake_flood(int unsigned first, int unsigned second, int unsigned dest);
    int unsigned sources[2];
    sources = '{first, second};
    while (overtake_flooding) begin
      @(posedge clk);
      foreach (sources[i])
        if (env.drivers[sources[i]].pending.size() < 2)
          env.send(env.generators[sources[i]].make_directed(sources[i], dest, 1, 8, KEEP_W));
    end
  endtask

  task automatic wait_accepted(phk_tb_frame frame, string what);
    longint start;
    start = env.now;
    while (frame.t_first_in < 0) begin
      @(posedge clk);
      if (env.now - start > 5000) tb_fail($sformatf("%s was not accepted at its source", what));
    end
  endtask

  task automatic test_reserved_overtake();
    int unsigned source;
    int unsigned port;
    int unsigned flood_first;
    int unsigned flood_second;
    int unsigned flood_dest;
    int unsigned stall_source;
    int unsigned limit;
    int unsigned land_margin;
    bit slot_at_entry;
    longint stall_start;
    longint entry;
    longint restart;
    longint released;
    longint start;
    logic [31:0] value[NUM_COUNTERS];
    phk_tb_frame open_frame;
    phk_tb_frame reserved_frame;
    phk_tb_frame stall_frame;

    if (MESH_X < 3 || MESH_Y < 4) tb_fail("reserved_overtake needs at least a 3x4 mesh");
    if (!$value$plusargs("slot_at_entry=%d", slot_at_entry)) slot_at_entry = 0;

    // The open packet goes east, then north through the flooded router, and the reserved
    // packet goes north, then east, around it.
    source = node_at(0, 1);
    port = node_at(1, 2);
    flood_first = node_at(1, 0);
    flood_second = node_at(1, 1);
    flood_dest = node_at(1, 3);
    stall_source = node_at(2, 2);

    // the reserved packet has at most 3H + 8 cycles to land on a free path, so the margin is wide
    land_margin = 400;
    limit = 300;
    clear_all_counters();
    clear_errors();
    apb_write(REG_STALL_LIMIT, limit);
    env.model.discard_seen = 1;
    env.model.kind(ERR_STALL, 1);
    env.model.kind(ERR_EGRESS_DROP, 0);
    env.model.kind(ERR_ERROR_DELIVERY, 0);

    // hold class 3 behind the flood
    env.scoreboard.draining[port] = 0;
    apb_write(REG_CLASS_WEIGHT, {8'd0, WEIGHT_RESET, WEIGHT_RESET, WEIGHT_RESET});
    overtake_flooding = 1;
    fork
      overtake_flood(flood_first, flood_second, flood_dest);
    join_none
    wait_cycles(500);

    // Both VCs of the class fit the open packet, so its tail leaves the source router whichever
    // VC it takes. Dimension order sends it east into the flood.
    apb_write(REG_CTRL, 32'(1) << CTRL_XY_ONLY);
    wait_cycles(10);
    open_frame = env.generators[source].make_directed(source, port, 3, 16, KEEP_W);
    env.send(open_frame);
    wait_accepted(open_frame, "the open packet");
    wait_cycles(200);
    apb_write(REG_CTRL, 32'(0));
    wait_cycles(20);
    reserved_frame = env.generators[source].make_directed(source, port, 3, 4, 9);
    if (slot_at_entry) begin
      env.send(reserved_frame);
      wait_accepted(reserved_frame, "the reserved packet");
      wait_cycles(land_margin);
    end

    // stop the sink under a frame from a third source until the port enters discard
    env.start_dead(port);
    stall_frame = env.generators[stall_source].make_directed(stall_source, port, 2, 32, KEEP_W);
    env.send(stall_frame);
    wait_accepted(stall_frame, "the frame to stall on");
    env.model.release_frame(stall_frame);
    start = env.now;
    while (!(m_axis_tvalid[port] && env.dead_stall_cycles > 0)) begin
      @(posedge clk);
      if (env.now - start > 5000) tb_fail("the frame to stall on never reached the port");
    end
    stall_start = env.now;
    while (env.dead_stall_cycles < limit) begin
      @(posedge clk);
      if (!m_axis_tvalid[port]) tb_fail("the held beat was withdrawn before discard entry");
    end
    entry = env.now;
    if (!slot_at_entry) begin
      env.send(reserved_frame);
      wait_accepted(reserved_frame, "the reserved packet");
      wait_cycles(land_margin);
    end else begin
      wait_cycles(100);
    end

    // the sink drains again and the port leaves discard at the next packet boundary
    restart = env.now;
    env.sinks[port].mode = SINK_ALWAYS;
    start = env.now;
    while (!env.scoreboard.dead_rule_seen) begin
      @(posedge clk);
      if (env.now - start > 5000) tb_fail("the held frame never ended after TREADY returned");
    end
    wait_cycles(300);
    env.dead_port = -1;
    if (open_frame.resolved)
      tb_fail($sformatf("%s left the flood before it was released, so nothing overtook it",
                        open_frame.describe()));

    // release the open packet
    released = env.now;
    overtake_flooding = 0;
    apb_write(REG_CLASS_WEIGHT, {4{WEIGHT_RESET}});
    env.scoreboard.resume(port, env.now);
    $display("flood %0d, %0d -> %0d; open %s accepted at %0d; reserved %s accepted at %0d",
             flood_first, flood_second, flood_dest, open_frame.describe(), open_frame.t_first_in,
             reserved_frame.describe(), reserved_frame.t_first_in);
    $display("port %0d: stall from %0d, discard entry at %0d, sink restarted at %0d, flood released at %0d",
             port, stall_start, entry, restart, released);

    start = env.now;
    while (!open_frame.resolved || !reserved_frame.resolved) begin
      @(posedge clk);
      if (env.now - start > 20000) break;
    end

    // the case must have been exercised
    if (!open_frame.delivered)
      tb_fail($sformatf("%s was retired, so it reached the port during discard and was not overtaken",
                        open_frame.describe()));
    $display("open packet first beat out at %0d, reserved packet %s", open_frame.t_first_out,
             reserved_frame.delivered ? $sformatf("first beat out at %0d", reserved_frame.t_first_out) : "retired");
    if (open_frame.t_first_out <= released)
      tb_fail($sformatf("%s was delivered at %0d, before its release at %0d, so it was not held",
                        open_frame.describe(), open_frame.t_first_out, released));
    if (slot_at_entry ? reserved_frame.t_first_in + land_margin > stall_start
                      : reserved_frame.t_first_in < entry || reserved_frame.t_first_in + land_margin > restart)
      tb_fail("the reserved packet was not sent early enough to land in its slot");
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(source, i, value[i]);
    if (value[CNT_OPEN_SENT] != 1 || value[CNT_RESERVED_SENT] != 1 || value[CNT_ORDERED_SENT] != 0)
      tb_fail($sformatf("node %0d sent %0d open, %0d reserved and %0d ordered packets, expected one open and one reserved",
                        source, value[CNT_OPEN_SENT], value[CNT_RESERVED_SENT], value[CNT_ORDERED_SENT]));
    read_counter(port, CNT_STALL_EVENTS, value[CNT_STALL_EVENTS]);
    if (value[CNT_STALL_EVENTS] != 1)
      tb_fail($sformatf("port %0d counted %0d stall events, expected one", port, value[CNT_STALL_EVENTS]));

    // delivery after the predecessor
    if (!reserved_frame.delivered)
      tb_fail($sformatf("%s was retired after its open predecessor was delivered (%s at discard entry)",
                        reserved_frame.describe(), slot_at_entry ? "in its slot" : "in the mesh"));
    if (reserved_frame.t_first_out <= open_frame.t_first_out)
      tb_fail($sformatf("%s was delivered ahead of its predecessor", reserved_frame.describe()));

    wait_traffic();
    drain();
    report_traffic("reserved_overtake");
    check_counters();
    check_kinds();
  endtask
