  // an ordered packet that overtakes its open predecessor, across discard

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

  // Frames of 64 flits in classes 0 to 2 from two sources through one link keep that link
  // requested in every cycle, because each source alone could fill it and holds space for
  // several frames at its own port. With class 3 at weight 0 a class 3 head waiting for the
  // link is not served until the flood stops. Each flood frame is handed over only while
  // CTRL.xy_only is set, so it keeps to its row.
  task automatic overtake_flood(int unsigned first, int unsigned first_to, int unsigned second,
                                int unsigned second_to, ref bit flooding);
    int unsigned sources[2];
    int unsigned dests[2];
    sources = '{first, second};
    dests = '{first_to, second_to};
    while (flooding) begin
      @(posedge clk);
      if (!env.model.xy_only) continue;
      foreach (sources[i])
        if (env.drivers[sources[i]].pending.size() < 2)
          env.send(env.generators[sources[i]].make_directed(sources[i], dests[i], $urandom_range(2), 64, KEEP_W));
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

  bit overtake_steering;

  // The open packet of a flow is held behind a flood on its adaptive path while its ordered
  // successor takes the escape path round it, lands first and waits in its pages, across a
  // discard period of the port. The open packet goes from (1,1) north to (1,2) and east to
  // (2,2), and the ordered one east to (2,1) and north to (2,2). Row 1 carries a flood from
  // (0,1) to (3,1) and from (2,1) to (3,0), whose backlog fills the input of (2,1) behind the
  // east link of (1,1), so the open head finds fewer free credits east and turns north. Row 2
  // carries a flood from (0,2) to (3,2) and from (1,2) to (3,3), which holds the open head at
  // the east output of (1,2).
  // CTRL.xy_only is cleared only for the cycles in which the open head is routed, and the row 1
  // flood ends before the ordered packet is sent.
  task automatic test_ordered_overtake();
    int unsigned source;
    int unsigned port;
    int unsigned stall_source;
    int unsigned limit;
    int unsigned land_margin;
    int open_place;
    int ordered_place;
    int open_seq;
    int ordered_seq;
    bit slot_at_entry;
    longint stall_start;
    longint entry;
    longint restart;
    longint released;
    longint start;
    longint row_beats[2];
    logic [31:0] value[NUM_COUNTERS];
    phk_tb_frame open_frame;
    phk_tb_frame ordered_frame;
    phk_tb_frame stall_frame;

    if (MESH_X < 4 || MESH_Y < 4) tb_fail("ordered_overtake needs at least a 4x4 mesh");
    if (!$value$plusargs("slot_at_entry=%d", slot_at_entry)) slot_at_entry = 0;

    source = node_at(1, 1);
    port = node_at(2, 2);
    stall_source = node_at(2, 3);

    // the ordered packet has at most 3H + 8 cycles to land on a free path, so the margin is wide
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

    // both floods on their rows
    env.scoreboard.draining[port] = 0;
    apb_write(REG_CLASS_WEIGHT, {8'd0, WEIGHT_RESET, WEIGHT_RESET, WEIGHT_RESET});
    apb_write(REG_CTRL, 32'(1) << CTRL_XY_ONLY);
    overtake_flooding = 1;
    overtake_steering = 1;
    fork
      overtake_flood(node_at(0, 1), node_at(3, 1), node_at(2, 1), node_at(3, 0), overtake_steering);
      overtake_flood(node_at(0, 2), node_at(3, 2), node_at(1, 2), node_at(3, 3), overtake_flooding);
    join_none

    // A flood starts from the standing share and grows its holding with a few requests, so the
    // open head waits until both floods fill their ports.
    start = env.now;
    do begin
      row_beats[0] = env.monitors[node_at(3, 1)].beats + env.monitors[node_at(3, 0)].beats;
      row_beats[1] = env.monitors[node_at(3, 2)].beats + env.monitors[node_at(3, 3)].beats;
      wait_cycles(400);
      if (env.now - start > 20000) tb_fail("the floods did not fill their links");
    end while (env.monitors[node_at(3, 1)].beats + env.monitors[node_at(3, 0)].beats - row_beats[0] < 380 ||
               env.monitors[node_at(3, 2)].beats + env.monitors[node_at(3, 3)].beats - row_beats[1] < 380);
    $display("both floods at full rate from cycle %0d", env.now);

    // the open head is routed adaptively, then the rows are pinned again
    open_frame = env.generators[source].make_directed(source, port, 3, 16, KEEP_W);
    apb_write(REG_CTRL, 32'(0));
    wait_cycles(10);
    env.send(open_frame);
    wait_accepted(open_frame, "the open packet");
    wait_cycles(20);
    apb_write(REG_CTRL, 32'(1) << CTRL_XY_ONLY);
    wait_cycles(100);
    if (open_frame.resolved) tb_fail($sformatf("%s passed the flood", open_frame.describe()));

    // the row 1 flood ends, and the ordered packet takes the escape path through it
    overtake_steering = 0;
    start = env.now;
    while (env.drivers[node_at(0, 1)].busy() || env.drivers[node_at(2, 1)].busy()) begin
      @(posedge clk);
      if (env.now - start > 20000) tb_fail("the row 1 flood did not end");
    end
    wait_cycles(1000);
    ordered_frame = env.generators[source].make_directed(source, port, 3, 4, 9);
    if (slot_at_entry) begin
      env.send(ordered_frame);
      wait_accepted(ordered_frame, "the ordered packet");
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
      env.send(ordered_frame);
      wait_accepted(ordered_frame, "the ordered packet");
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

    // the ordered head must be at the port while the open one is still held
    open_place = landing_place(open_frame, MODE_OPEN, open_seq);
    ordered_place = landing_place(ordered_frame, MODE_ORDERED, ordered_seq);
    $display("port %0d before the release: ordered head %s, open head %s", port,
             landing_text(ordered_place, ordered_seq), landing_text(open_place, open_seq));
    if (open_place >= 0)
      tb_fail($sformatf("%s landed at port %0d before its release, so nothing overtook it",
                        open_frame.describe(), port));
    if (ordered_place < 0)
      tb_fail($sformatf("%s had not landed at port %0d when its predecessor was released",
                        ordered_frame.describe(), port));
    if (open_frame.resolved)
      tb_fail($sformatf("%s left the flood before it was released, so nothing overtook it",
                        open_frame.describe()));

    // release the open packet
    released = env.now;
    overtake_flooding = 0;
    apb_write(REG_CLASS_WEIGHT, {4{WEIGHT_RESET}});
    apb_write(REG_CTRL, 32'(0));
    env.scoreboard.resume(port, env.now);
    $display("open %s accepted at %0d; ordered %s accepted at %0d", open_frame.describe(), open_frame.t_first_in,
             ordered_frame.describe(), ordered_frame.t_first_in);
    $display("port %0d: stall from %0d, discard entry at %0d, sink restarted at %0d, flood released at %0d",
             port, stall_start, entry, restart, released);

    start = env.now;
    while (!open_frame.resolved || !ordered_frame.resolved) begin
      @(posedge clk);
      if (env.now - start > 20000) break;
    end

    // the case must have been exercised
    if (!open_frame.delivered)
      tb_fail($sformatf("%s was retired, so it reached the port during discard and was not overtaken",
                        open_frame.describe()));
    $display("open packet first beat out at %0d, ordered packet %s", open_frame.t_first_out,
             ordered_frame.delivered ? $sformatf("first beat out at %0d", ordered_frame.t_first_out) : "retired");
    if (open_frame.t_first_out <= released)
      tb_fail($sformatf("%s was delivered at %0d, before its release at %0d, so it was not held",
                        open_frame.describe(), open_frame.t_first_out, released));
    if (slot_at_entry ? ordered_frame.t_first_in + land_margin > stall_start
                      : ordered_frame.t_first_in < entry || ordered_frame.t_first_in + land_margin > restart)
      tb_fail("the ordered packet was not sent early enough to land before its predecessor was released");
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(source, i, value[i]);
    if (value[CNT_OPEN_SENT] != 1 || value[CNT_ORDERED_SENT] != 1 || value[CNT_SPACE_REQUESTS] != 0
        || value[CNT_ADMIT_WAITS] != 0)
      tb_fail($sformatf("node %0d sent %0d open and %0d ordered packets with %0d requests and %0d waits, expected one open and one ordered",
                        source, value[CNT_OPEN_SENT], value[CNT_ORDERED_SENT], value[CNT_SPACE_REQUESTS],
                        value[CNT_ADMIT_WAITS]));
    read_counter(port, CNT_STALL_EVENTS, value[CNT_STALL_EVENTS]);
    if (value[CNT_STALL_EVENTS] != 1)
      tb_fail($sformatf("port %0d counted %0d stall events, expected one", port, value[CNT_STALL_EVENTS]));

    // delivery after the predecessor
    if (!ordered_frame.delivered)
      tb_fail($sformatf("%s was retired after its open predecessor was delivered (%s at discard entry)",
                        ordered_frame.describe(), slot_at_entry ? "landed before discard entry" : "sent during discard"));
    if (ordered_frame.t_first_out <= open_frame.t_first_out)
      tb_fail($sformatf("%s was delivered ahead of its predecessor", ordered_frame.describe()));

    // landing order at the port
    open_place = landing_place(open_frame, MODE_OPEN, open_seq);
    ordered_place = landing_place(ordered_frame, MODE_ORDERED, ordered_seq);
    $display("port %0d heads: ordered %s, open %s, %0d heads in all", port,
             landing_text(ordered_place, ordered_seq), landing_text(open_place, open_seq),
             landing_cycle.size());
    if (open_place < 0) tb_fail($sformatf("no open head of %s landed at port %0d", open_frame.describe(), port));
    if (open_place < ordered_place)
      tb_fail($sformatf("%s landed at port %0d ahead of the ordered packet", open_frame.describe(), port));
    if (ordered_seq != (open_seq + 1) % (1 << SEQ_W))
      tb_fail($sformatf("the ordered head carries sequence number %0d after the open head's %0d",
                        ordered_seq, open_seq));
    overtake_tracking = 0;
    wait_cycles(2);
    if (landing_cycle.size() != 3)
      tb_fail($sformatf("%0d heads landed at port %0d, where three packets were sent", landing_cycle.size(), port));

    wait_traffic();
    drain();
    report_traffic("ordered_overtake");
    check_counters();
    check_kinds();
  endtask
