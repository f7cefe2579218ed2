  // reserved overtake across discard

  bit overtake_flooding;
  bit overtake_tracking;
  longint landing_cycle[$];

  initial begin
    overtake_flooding = 0;
    overtake_tracking = 0;
  end

`ifdef PHK_UNIT_PROBES
  import "DPI-C" function void phk_landing_clear();
  import "DPI-C" function int phk_landing_count(input int unsigned node);
  import "DPI-C" function int phk_landing_find(input int unsigned node, input int unsigned src,
                                               input int unsigned cls, input int unsigned mode,
                                               output int seq);
`endif

  // place of the frame's head among the heads landed at its port since the clear, or -1
  function automatic int landing_place(phk_tb_frame frame, mode_e mode, output int seq);
    seq = -1;
`ifdef PHK_UNIT_PROBES
    return phk_landing_find(frame.dest, frame.src, frame.cls, mode, seq);
`else
    tb_fail("this bench is built without the landing probe");
    return -1;
`endif
  endfunction

  // The probe calls at the same edge may come before or after this process, so a cycle can
  // be one late.
  task automatic track_landings(int unsigned port);
`ifdef PHK_UNIT_PROBES
    phk_landing_clear();
    landing_cycle.delete();
    while (overtake_tracking) begin
      @(posedge clk);
      while (landing_cycle.size() < phk_landing_count(port)) landing_cycle.push_back(env.now);
    end
`endif
  endtask

  function automatic string landing_text(int place, int seq);
    if (place < 0) return "not landed";
    return $sformatf("seq %0d landed %0d at about cycle %0d", seq, place,
                     place < landing_cycle.size() ? landing_cycle[place] : -1);
  endfunction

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
    int open_place;
    int reserved_place;
    int open_seq;
    int reserved_seq;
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

    overtake_tracking = 1;
    fork
      track_landings(port);
    join_none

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

    // the reserved head must be at the port while the open one is still held
    open_place = landing_place(open_frame, MODE_OPEN, open_seq);
    reserved_place = landing_place(reserved_frame, MODE_RESERVED, reserved_seq);
    $display("port %0d before the release: reserved head %s, open head %s", port,
             landing_text(reserved_place, reserved_seq), landing_text(open_place, open_seq));
    if (open_place >= 0)
      tb_fail($sformatf("%s landed at port %0d before its release, so nothing overtook it",
                        open_frame.describe(), port));
    if (reserved_place < 0)
      tb_fail($sformatf("%s had not landed at port %0d when its predecessor was released",
                        reserved_frame.describe(), port));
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

    // landing order at the port
    open_place = landing_place(open_frame, MODE_OPEN, open_seq);
    reserved_place = landing_place(reserved_frame, MODE_RESERVED, reserved_seq);
    $display("port %0d heads: reserved %s, open %s, %0d heads in all", port,
             landing_text(reserved_place, reserved_seq), landing_text(open_place, open_seq),
             landing_cycle.size());
    if (open_place < 0) tb_fail($sformatf("no open head of %s landed at port %0d", open_frame.describe(), port));
    if (open_place < reserved_place)
      tb_fail($sformatf("%s landed at port %0d ahead of the reserved packet", open_frame.describe(), port));
    if (reserved_seq != (open_seq + 1) % (1 << SEQ_W))
      tb_fail($sformatf("the reserved head carries sequence number %0d after the open head's %0d",
                        reserved_seq, open_seq));
    overtake_tracking = 0;
    wait_cycles(2);
    if (landing_cycle.size() != 3)
      tb_fail($sformatf("%0d heads landed at port %0d, where three packets were sent", landing_cycle.size(), port));

    wait_traffic();
    drain();
    report_traffic("reserved_overtake");
    check_counters();
    check_kinds();
  endtask
