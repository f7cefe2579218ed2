  // state table ECC

  typedef enum int {
    STATE_SENT_HEAD,
    STATE_SENT_ACK,
    STATE_ACKED_HEAD,
    STATE_ACKED_ACK,
    STATE_STATIC,
    STATE_PROGRESS,
    STATE_EXPECTED_SELECT,
    STATE_EXPECTED_CHECK
  } state_ram_e;

  localparam int unsigned STATE_PLACE = 7;

  // flow of the last case
  int unsigned state_src;
  int unsigned state_dest;
  int unsigned state_cls;
  localparam int unsigned STATE_FILL_FLITS = 100;

  function automatic int unsigned state_table(state_ram_e ram);
    case (ram)
      STATE_SENT_HEAD, STATE_SENT_ACK: return 0;
      STATE_ACKED_HEAD, STATE_ACKED_ACK: return 1;
      STATE_STATIC: return 2;
      STATE_PROGRESS: return 3;
      default: return 4;
    endcase
  endfunction

`ifdef PHK_UNIT_PROBES
  import "DPI-C" function int phk_state_ram_width(input string where);
`endif

  // The coded width is taken from the probe, because a bit flipped past the word is no fault
  // at all and the case then passes or fails for the wrong reason.
  function automatic int unsigned state_code_width(state_ram_e ram);
    int width;
`ifdef PHK_UNIT_PROBES
    width = phk_state_ram_width({state_unit_path(ram, 0), "."});
    if (width <= 0) tb_fail($sformatf("no state probe under %s", state_unit_path(ram, 0)));
`else
    case (ram)
      STATE_SENT_HEAD: width = 26;
      STATE_STATIC: width = 22;
      STATE_PROGRESS: width = 35;
      STATE_EXPECTED_SELECT, STATE_EXPECTED_CHECK: width = 18;
      default: width = 13;
    endcase
`endif
    return width;
  endfunction

  function automatic string state_unit(state_ram_e ram);
    case (ram)
      STATE_SENT_HEAD: return "u_admit.u_sent_head";
      STATE_SENT_ACK: return "u_admit.u_sent_ack";
      STATE_ACKED_HEAD: return "u_admit.u_acked_head";
      STATE_ACKED_ACK: return "u_admit.u_acked_ack";
      STATE_STATIC: return "u_egress.u_desc.u_static";
      STATE_PROGRESS: return "u_egress.u_desc.u_progress";
      STATE_EXPECTED_SELECT: return "u_egress.u_decide.gen_bank[0].u_expected";
      default: return "u_egress.u_decide.gen_bank[1].u_expected";
    endcase
  endfunction

  function automatic string state_unit_path(state_ram_e ram, int unsigned node);
    return $sformatf("gen_node[%0d].u_node.%s", node, state_unit(ram));
  endfunction

  function automatic string state_ram_path(state_ram_e ram, int unsigned node, int unsigned copy);
    return $sformatf("%s.gen_copy[%0d].u_ram", state_unit_path(ram, node), copy);
  endfunction

  function automatic int unsigned other_node(int unsigned avoid[$]);
    int unsigned node;
    do node = $urandom_range(env.nodes - 1); while (listed(avoid, node));
    return node;
  endfunction

  task automatic read_modes(int unsigned node, output logic [31:0] modes[4]);
    read_counter(node, CNT_OPEN_SENT, modes[0]);
    read_counter(node, CNT_ORDERED_SENT, modes[1]);
    read_counter(node, CNT_SPACE_REQUESTS, modes[2]);
    read_counter(node, CNT_ADMIT_WAITS, modes[3]);
  endtask

  // Packets sent open and ordered, against the mode rule: open when nothing of the flow is
  // outstanding. Every case keeps its packets within the standing share, so none requests
  // space or waits.
  task automatic check_modes(int unsigned node, logic [31:0] earlier[4], int unsigned open, int unsigned ordered);
    logic [31:0] after[4];
    read_modes(node, after);
    if (after[0] - earlier[0] != open || after[1] - earlier[1] != ordered || after[2] != earlier[2]
        || after[3] != earlier[3])
      tb_fail($sformatf("node %0d sent %0d open and %0d ordered packets with %0d requests and %0d waits, expected %0d open and %0d ordered",
                        node, after[0] - earlier[0], after[1] - earlier[1], after[2] - earlier[2],
                        after[3] - earlier[3], open, ordered));
  endtask

  task automatic wait_applied(int slot, string where, int unsigned limit);
    longint start;
    start = env.now;
    while (phk_fault_pkg::phk_fault_was_applied(slot) == 0 && env.now - start < limit) @(posedge clk);
    if (phk_fault_pkg::phk_fault_was_applied(slot) == 0) begin
      phk_fault_pkg::phk_fault_clear();
      tb_fail($sformatf("no write reached %s", where));
    end
  endtask

  // Poll the ECC counter of the node until the read the case aims at, so that the error is
  // shown to be found by that read and not by a later one.
  task automatic wait_state_count(int unsigned node, bit double_bit, logic [31:0] earlier, int unsigned limit);
    logic [31:0] value;
    longint start;
    start = env.now;
    do read_counter(node, double_bit ? CNT_ECC_UNCORRECTED : CNT_ECC_CORRECTED, value);
    while (value == earlier && env.now - start < limit);
    if (value == earlier)
      tb_fail($sformatf("node %0d counted no %s error within %0d cycles", node,
                        double_bit ? "double-bit" : "single-bit", limit));
  endtask

  // Tables 0 and 1 at the source. The damaged write comes from the first packet, its head for
  // table 0 and its acknowledgement for table 1. The next read of that RAM is the one the case
  // counts: the acknowledgement of the first packet or the head and acknowledgement of the
  // second. A packet on another flow of the source goes between them.
  task automatic state_admission(state_ram_e ram, int unsigned copy, int flip_a, int flip_b, output int unsigned node);
    int unsigned src;
    int unsigned dest;
    int unsigned other;
    int unsigned cls;
    int slot;
    string where;
    logic [31:0] modes[4];
    int unsigned avoid[$];

    src = $urandom_range(env.nodes - 1);
    avoid = '{src};
    dest = other_node(avoid);
    avoid.push_back(dest);
    other = other_node(avoid);
    cls = $urandom_range(NUM_CLASSES - 1);
    node = src;
    {state_src, state_dest, state_cls} = {src, dest, cls};
    where = state_ram_path(ram, src, copy);
    read_modes(src, modes);

    slot = phk_fault_pkg::phk_fault_add(where, 0, 0, 0, flip_a, flip_b);
    if (slot < 0) tb_fail("no free fault slot");
    env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
    drain(20000);
    wait_applied(slot, where, 0);
    $display("%s: bits %0d %0d, flow %0d -> %0d class %0d", where, flip_a, flip_b, src, dest, cls);

    env.send(env.generators[src].make_directed(src, other, $urandom_range(NUM_CLASSES - 1), $urandom_range(8, 1),
                                               KEEP_W));
    drain(20000);
    env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
    drain(20000);
    check_modes(src, modes, 3, 0);
  endtask

  // Tables 2 and 3 at the destination. Two packets from another source are held at the
  // stopped sink. The first is a landing VC long, more than the output stage reads ahead, so
  // the reader stays on it and the target waits in the ready queue behind the second. A target
  // taken in the cycle after its write would get the forwarded word and find nothing. The
  // fault matches the target's source and class in table 2 and the write of its tail in table
  // 3, since every flit rewrites the progress word.
  task automatic state_descriptor(state_ram_e ram, int unsigned copy, int flip_a, int flip_b, output int unsigned node);
    int unsigned src;
    int unsigned dest;
    int unsigned lead;
    int unsigned cls;
    int slot;
    string where;
    logic [31:0] modes[4];
    logic [31:0] lead_modes[4];
    int unsigned avoid[$];

    dest = $urandom_range(env.nodes - 1);
    avoid = '{dest};
    src = other_node(avoid);
    avoid.push_back(src);
    lead = other_node(avoid);
    cls = $urandom_range(NUM_CLASSES - 1);
    node = dest;
    {state_src, state_dest, state_cls} = {src, dest, cls};
    where = state_ram_path(ram, dest, copy);
    read_modes(src, modes);
    read_modes(lead, lead_modes);

    env.sinks[dest].mode = SINK_DEAD;
    env.send(env.generators[lead].make_directed(lead, dest, cls, VC_DEPTH, KEEP_W));
    env.send(env.generators[lead].make_directed(lead, dest, (cls + 1) % NUM_CLASSES, 2, KEEP_W));
    wait_cycles(150);

    if (ram == STATE_STATIC) slot = phk_fault_pkg::phk_fault_add(where, 0, 8, (src << 2) | cls, flip_a, flip_b);
    else slot = phk_fault_pkg::phk_fault_add(where, 2, 1, 1, flip_a, flip_b);
    if (slot < 0) tb_fail("no free fault slot");
    env.send(env.generators[src].make_directed(src, dest, cls, 8, $urandom_range(KEEP_W, 1)));
    wait_applied(slot, where, 300);
    $display("%s: bits %0d %0d, flow %0d -> %0d class %0d", where, flip_a, flip_b, src, dest, cls);
    wait_cycles(20);
    env.sinks[dest].mode = SINK_ALWAYS;
    drain(20000);
    check_modes(src, modes, 1, 0);
    check_modes(lead, lead_modes, 2, 0);
  endtask

  // promoted packet of the flow

  localparam int unsigned OVERTAKE_OPEN_FLITS = 16;
  localparam int unsigned OVERTAKE_ORDERED_FLITS = 4;
  localparam int unsigned OVERTAKE_LAND_MARGIN = 400;

  bit state_flooding;
  bit state_steering;

  // The promotion bank is written only when a waiting packet is promoted, so its cases use
  // the flow from (1,1) to (2,2) in class 3, whose open packet the floods below can hold while
  // an ordered one overtakes it.
  function automatic void overtake_flow(output int unsigned src, output int unsigned dest, output int unsigned cls);
    src = node_at(1, 1);
    dest = node_at(2, 2);
    cls = NUM_CLASSES - 1;
  endfunction

  localparam int unsigned OVERTAKE_ATTEMPTS = 4;

  // The open packet turns north at (1,1) away from the row 1 flood and is held at the east
  // output of (1,2) by the row 2 flood, with its class at weight 0. The row 1 flood then ends
  // and the ordered packet goes east and north on the escape path, lands first and waits in
  // its pages. Floods are handed over only while CTRL.xy_only is set, so they keep to their
  // rows. The ordered packet is not sent once the open head has landed, because it would then
  // be sent open.
  task automatic overtake_hold(phk_tb_frame open_frame, phk_tb_frame ordered_frame, output bit held,
                               output bit ordered_sent);
    int unsigned port;
    int open_place;
    int ordered_place;
    int seq;
    longint start;
    longint row_beats[2];

    if (MESH_X < 4 || MESH_Y < 4) tb_fail("an overtake needs at least a 4x4 mesh");
    port = open_frame.dest;
    held = 0;
    ordered_sent = 0;
`ifdef PHK_UNIT_PROBES
    phk_landing_clear();
`endif

    // both floods
    env.scoreboard.draining[port] = 0;
    apb_write(REG_CLASS_WEIGHT, {8'd0, WEIGHT_RESET, WEIGHT_RESET, WEIGHT_RESET});
    apb_write(REG_CTRL, 32'(1) << CTRL_XY_ONLY);
    state_flooding = 1;
    state_steering = 1;
    fork
      overtake_flood(node_at(0, 1), node_at(3, 1), node_at(2, 1), node_at(3, 0), state_steering);
      overtake_flood(node_at(0, 2), node_at(3, 2), node_at(1, 2), node_at(3, 3), state_flooding);
    join_none

    start = env.now;
    do begin
      row_beats[0] = env.monitors[node_at(3, 1)].beats + env.monitors[node_at(3, 0)].beats;
      row_beats[1] = env.monitors[node_at(3, 2)].beats + env.monitors[node_at(3, 3)].beats;
      wait_cycles(400);
      if (env.now - start > 20000) tb_fail("the floods did not fill their links");
    end while (env.monitors[node_at(3, 1)].beats + env.monitors[node_at(3, 0)].beats - row_beats[0] < 380 ||
               env.monitors[node_at(3, 2)].beats + env.monitors[node_at(3, 3)].beats - row_beats[1] < 380);

    // open head routed adaptively
    apb_write(REG_CTRL, 32'(0));
    wait_cycles(10);
    env.send(open_frame);
    wait_accepted(open_frame, "the open packet");
    wait_cycles(20);
    apb_write(REG_CTRL, 32'(1) << CTRL_XY_ONLY);
    wait_cycles(100);

    // row 1 clear for the ordered packet
    state_steering = 0;
    start = env.now;
    while (env.drivers[node_at(0, 1)].busy() || env.drivers[node_at(2, 1)].busy()) begin
      @(posedge clk);
      if (env.now - start > 20000) tb_fail("the row 1 flood did not end");
    end
    wait_cycles(1000);
    if (landing_place(open_frame, MODE_OPEN, seq) >= 0 || open_frame.resolved) begin
      $display("%s reached port %0d past the flood", open_frame.describe(), port);
      return;
    end
    env.send(ordered_frame);
    ordered_sent = 1;
    wait_accepted(ordered_frame, "the ordered packet");
    wait_cycles(OVERTAKE_LAND_MARGIN);

    open_place = landing_place(open_frame, MODE_OPEN, seq);
    ordered_place = landing_place(ordered_frame, MODE_ORDERED, seq);
    if (open_place >= 0 || open_frame.resolved) begin
      $display("%s reached port %0d past the flood behind its ordered successor", open_frame.describe(), port);
      return;
    end
    if (ordered_place < 0)
      tb_fail($sformatf("%s had not landed at port %0d while its predecessor was held", ordered_frame.describe(),
                        port));
    held = 1;
  endtask

  task automatic overtake_stop(int unsigned port);
    state_flooding = 0;
    state_steering = 0;
    apb_write(REG_CLASS_WEIGHT, {4{WEIGHT_RESET}});
    apb_write(REG_CTRL, 32'(0));
    env.scoreboard.resume(port, env.now);
  endtask

  // Pairs of the flow until an ordered packet waits at the port for its held open predecessor.
  // Every frame sent is returned, the held pair last, with the packets sent in each mode.
  task automatic overtake(int unsigned src, int unsigned dest, int unsigned cls, output phk_tb_frame frames[$],
                          output int unsigned opens, output int unsigned ordereds);
    phk_tb_frame open_frame;
    phk_tb_frame ordered_frame;
    bit held;
    bit ordered_sent;

    frames.delete();
    opens = 0;
    ordereds = 0;
    for (int attempt = 0; attempt < OVERTAKE_ATTEMPTS; attempt++) begin
      open_frame = env.generators[src].make_directed(src, dest, cls, OVERTAKE_OPEN_FLITS, $urandom_range(KEEP_W, 1));
      ordered_frame = env.generators[src].make_directed(src, dest, cls, OVERTAKE_ORDERED_FLITS,
                                                        $urandom_range(KEEP_W, 1));
      overtake_hold(open_frame, ordered_frame, held, ordered_sent);
      frames.push_back(open_frame);
      opens++;
      if (ordered_sent) begin
        frames.push_back(ordered_frame);
        ordereds++;
      end
      if (held) return;
      overtake_stop(dest);
      drain(20000);
    end
    tb_fail($sformatf("no ordered packet overtook its open predecessor from %0d to %0d in %0d attempts", src, dest,
                      OVERTAKE_ATTEMPTS));
  endtask

  // The open packet is released, appended at its decision, and the waiting ordered packet is
  // promoted behind it.
  task automatic overtake_release(phk_tb_frame open_frame, phk_tb_frame ordered_frame);
    int unsigned port;
    int open_place;
    int ordered_place;
    int open_seq;
    int ordered_seq;
    longint start;

    port = open_frame.dest;
    overtake_stop(port);
    start = env.now;
    while (!open_frame.resolved || !ordered_frame.resolved) begin
      @(posedge clk);
      if (env.now - start > 20000) tb_fail("the overtaken pair was not delivered after the release");
    end
    if (!open_frame.delivered || !ordered_frame.delivered)
      tb_fail($sformatf("%s and %s were not both delivered", open_frame.describe(), ordered_frame.describe()));
    if (ordered_frame.t_first_out <= open_frame.t_first_out)
      tb_fail($sformatf("%s was delivered ahead of its predecessor", ordered_frame.describe()));

    open_place = landing_place(open_frame, MODE_OPEN, open_seq);
    ordered_place = landing_place(ordered_frame, MODE_ORDERED, ordered_seq);
    $display("port %0d: ordered head seq %0d landed %0d, open head seq %0d landed %0d", port, ordered_seq,
             ordered_place, open_seq, open_place);
    if (open_place < ordered_place)
      tb_fail($sformatf("%s landed at port %0d ahead of the ordered packet", open_frame.describe(), port));
    if (ordered_seq != (open_seq + 1) % (1 << SEQ_W))
      tb_fail($sformatf("the ordered head carries sequence number %0d after the open head's %0d", ordered_seq,
                        open_seq));
    drain(20000);
  endtask

  // Table 4 at the destination. The damaged write is the advance made by a first packet, and
  // the read that counts it is the decision of the second head of the flow. The sink is stopped
  // so that the second packet, a landing VC long and more than the output stage reads ahead,
  // stays unacknowledged and the third is sent ordered behind it. The third decision reads
  // the word as rewritten by the second advance and finds nothing. In the promotion bank the
  // first packet is an ordered one that overtook its open predecessor, and the damaged write
  // is the advance made by its promotion.
  task automatic state_expected(state_ram_e ram, int unsigned copy, int flip_a, int flip_b, output int unsigned node);
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned avoid[$];
    int unsigned opens;
    int unsigned ordereds;
    int slot;
    string where;
    logic [31:0] modes[4];
    logic [31:0] earlier;
    phk_tb_frame second;
    phk_tb_frame pair[$];

    if (ram == STATE_EXPECTED_CHECK) begin
      overtake_flow(src, dest, cls);
    end else begin
      dest = $urandom_range(env.nodes - 1);
      avoid = '{dest};
      src = other_node(avoid);
      cls = $urandom_range(NUM_CLASSES - 1);
    end
    node = dest;
    {state_src, state_dest, state_cls} = {src, dest, cls};
    where = state_ram_path(ram, dest, copy);
    read_modes(src, modes);

    if (ram == STATE_EXPECTED_CHECK) begin
      overtake(src, dest, cls, pair, opens, ordereds);
      slot = phk_fault_pkg::phk_fault_add(where, 0, 0, 0, flip_a, flip_b);
      if (slot < 0) tb_fail("no free fault slot");
      overtake_release(pair[pair.size()-2], pair[pair.size()-1]);
    end else begin
      slot = phk_fault_pkg::phk_fault_add(where, 0, 0, 0, flip_a, flip_b);
      if (slot < 0) tb_fail("no free fault slot");
      env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
      drain(20000);
      opens = 1;
      ordereds = 0;
    end
    wait_applied(slot, where, 0);
    $display("%s: bits %0d %0d, flow %0d -> %0d class %0d", where, flip_a, flip_b, src, dest, cls);
    read_counter(dest, flip_b >= 0 ? CNT_ECC_UNCORRECTED : CNT_ECC_CORRECTED, earlier);

    env.sinks[dest].mode = SINK_DEAD;
    second = env.generators[src].make_directed(src, dest, cls, VC_DEPTH, KEEP_W);
    env.send(second);
    wait_state_count(dest, flip_b >= 0, earlier, 400);
    env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
    wait_cycles(200);
    if (second.t_first_out >= 0) tb_fail($sformatf("%s left the stopped sink", second.describe()));
    env.sinks[dest].mode = SINK_ALWAYS;
    drain(20000);
    check_modes(src, modes, opens + 1, ordereds + 1);
  endtask

  // One error in one copy of one RAM. It must be counted once at its node, logged as the only
  // error of the case, and change nothing else.
  task automatic state_case(state_ram_e ram, bit double_bit);
    int unsigned copy;
    int unsigned node;
    int unsigned width;
    int flip_a;
    int flip_b;
    err_kind_e kind;
    logic [31:0] count;

    copy = $urandom_range(1);
    width = state_code_width(ram);
    flip_a = $urandom_range(width - 1);
    flip_b = -1;
    if (double_bit) do flip_b = $urandom_range(width - 1); while (flip_b == flip_a);
    kind = double_bit ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE;
    clear_errors();

    case (ram)
      STATE_SENT_HEAD, STATE_SENT_ACK, STATE_ACKED_HEAD, STATE_ACKED_ACK:
        state_admission(ram, copy, flip_a, flip_b, node);
      STATE_STATIC, STATE_PROGRESS: state_descriptor(ram, copy, flip_a, flip_b, node);
      default: state_expected(ram, copy, flip_a, flip_b, node);
    endcase

    if (double_bit) env.model.ecc_double_at[node]++;
    else env.model.ecc_single_at[node]++;
    env.model.kind(kind, 1);
    check_counters();
    check_kinds();
    expect_read(REG_ERR_LOG0, log_word(kind, node, ecc_detail(STATE_PLACE, state_table(ram))),
                $sformatf("%s in %s", kind.name(), ram.name()));
    apb_read(REG_ERR_LOG1, count);
    if (count != 1) tb_fail($sformatf("ERR_LOG1 counted %0d reports for one error in %s", count, ram.name()));
  endtask

  task automatic test_state_ecc();
    int unsigned rounds;
    state_ram_e ram;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;

    // A stopped sink holds TREADY low for at most about 920 cycles, the drain interval
    // below, and the stall limit is the largest that keeps the progress bound for it.
    env.model.drain_interval = 963;
    apb_write(REG_STALL_LIMIT, 1088 * 963);
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    wait_cycles(1000);

    for (int round = 0; round < rounds; round++)
      for (int r = 0; r <= int'(STATE_EXPECTED_CHECK); r++) begin
        ram = state_ram_e'(r);
        state_case(ram, 0);
        state_case(ram, 1);
      end
    report_traffic("state_ecc");
  endtask

  // state table scrub

`ifdef PHK_UNIT_PROBES
  import "DPI-C" function void phk_state_ram_clear();
  import "DPI-C" function int phk_state_ram_counts(input string where, output longint writes, output longint reads,
                                                   output longint corrected, output longint doubles,
                                                   output longint lost);
`endif

  // reads of the RAM and reads that found an error, since the last clear
  task automatic scrub_reads(state_ram_e ram, int unsigned node, output longint reads, output longint flagged);
    longint writes;
    longint corrected;
    longint doubles;
    longint lost;
    string where;
    where = {state_unit_path(ram, node), "."};
`ifdef PHK_UNIT_PROBES
    if (phk_state_ram_counts(where, writes, reads, corrected, doubles, lost) == 0)
      tb_fail($sformatf("no state probe under %s", where));
`else
    tb_fail("this bench is built without the state probe");
`endif
    flagged = corrected + doubles;
  endtask

  task automatic scrub_clear();
`ifdef PHK_UNIT_PROBES
    phk_state_ram_clear();
`endif
  endtask

  // the sink of the node stopped, so that a packet longer than the output stage reads ahead
  // stays unacknowledged
  task automatic scrub_block(int unsigned dest);
    env.sinks[dest].mode = SINK_DEAD;
    wait_cycles(20);
  endtask

  // Tables 0 and 1 at the source, with reads of the damaged word that no write follows. The
  // second packet of the flow is held unacknowledged at the stopped sink, and the third is sent
  // ordered behind it. For the head copy of
  // table 1 the damaged write is the acknowledgement of the first packet and both later
  // heads read it. For the acknowledgement copy of table 0 it is the head of the third
  // packet, and both acknowledgements read it once the sink runs again.
  task automatic scrub_admission(state_ram_e ram, int unsigned copy, int flip_a, int flip_b, output int unsigned node,
                                 output longint reads, output longint flagged);
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int slot;
    string where;
    logic [31:0] modes[4];
    int unsigned avoid[$];
    phk_tb_frame second;

    src = $urandom_range(env.nodes - 1);
    avoid = '{src};
    dest = other_node(avoid);
    avoid.push_back(dest);
    cls = $urandom_range(NUM_CLASSES - 1);
    node = src;
    {state_src, state_dest, state_cls} = {src, dest, cls};
    where = state_ram_path(ram, src, copy);
    read_modes(src, modes);

    if (ram == STATE_ACKED_HEAD) begin
      slot = phk_fault_pkg::phk_fault_add(where, 0, 0, 0, flip_a, flip_b);
      if (slot < 0) tb_fail("no free fault slot");
    end
    env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
    drain(20000);
    if (ram == STATE_ACKED_HEAD) begin
      wait_applied(slot, where, 0);
      scrub_clear();
    end

    scrub_block(dest);
    second = env.generators[src].make_directed(src, dest, cls, VC_DEPTH, KEEP_W);
    env.send(second);
    wait_accepted(second, "the held packet");
    wait_cycles(60);
    if (ram == STATE_SENT_ACK) begin
      slot = phk_fault_pkg::phk_fault_add(where, 0, 0, 0, flip_a, flip_b);
      if (slot < 0) tb_fail("no free fault slot");
    end
    env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
    if (ram == STATE_SENT_ACK) begin
      wait_applied(slot, where, 300);
      scrub_clear();
    end
    $display("%s: bits %0d %0d, flow %0d -> %0d class %0d", where, flip_a, flip_b, src, dest, cls);
    wait_cycles(100);

    // reads between the damaged write and the next write of the word
    if (ram == STATE_ACKED_HEAD) scrub_reads(ram, node, reads, flagged);
    env.sinks[dest].mode = SINK_ALWAYS;
    drain(20000);
    if (ram == STATE_SENT_ACK) scrub_reads(ram, node, reads, flagged);
    check_modes(src, modes, 2, 1);
  endtask

  // One error in one copy of one word, then more traffic on the flow that owns it. Only the
  // first read that finds the error may count it.
  task automatic scrub_case(state_ram_e ram, bit double_bit);
    int unsigned copy;
    int unsigned node;
    int unsigned width;
    int unsigned src;
    int unsigned dest;
    int flip_a;
    int flip_b;
    longint reads;
    longint flagged;
    longint window_reads;
    longint window_flagged;
    logic [31:0] count;
    logic [31:0] modes[4];
    err_kind_e kind;

    copy = $urandom_range(1);
    width = state_code_width(ram);
    flip_a = $urandom_range(width - 1);
    flip_b = -1;
    if (double_bit) do flip_b = $urandom_range(width - 1); while (flip_b == flip_a);
    kind = double_bit ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE;
    clear_errors();
    scrub_clear();

    window_reads = -1;
    window_flagged = -1;
    case (ram)
      STATE_SENT_ACK, STATE_ACKED_HEAD: scrub_admission(ram, copy, flip_a, flip_b, node, window_reads, window_flagged);
      STATE_SENT_HEAD, STATE_ACKED_ACK: state_admission(ram, copy, flip_a, flip_b, node);
      STATE_STATIC, STATE_PROGRESS: state_descriptor(ram, copy, flip_a, flip_b, node);
      default: state_expected(ram, copy, flip_a, flip_b, node);
    endcase

    // later packets of the flows at the node read the words again
    src = state_src;
    dest = state_dest;
    read_modes(src, modes);
    for (int i = 0; i < 4; i++) begin
      env.send(env.generators[src].make_directed(src, dest, state_cls, $urandom_range(8, 1), $urandom_range(KEEP_W, 1)));
      drain(20000);
    end
    check_modes(src, modes, 4, 0);

    scrub_reads(ram, node, reads, flagged);
    $display("%s %s at node %0d: %0d reads of the RAM flagged an error, %0d reads and %0d flagged before the word was written again",
             ram.name(), double_bit ? "double" : "single", node, flagged, window_reads, window_flagged);
    if (ram inside {STATE_SENT_ACK, STATE_ACKED_HEAD} && window_reads < 2)
      tb_fail($sformatf("the damaged word in %s was read %0d times before its next write, so the case was not exercised",
                        ram.name(), window_reads));

    if (double_bit) env.model.ecc_double_at[node]++;
    else env.model.ecc_single_at[node]++;
    env.model.kind(kind, 1);
    check_counters();
    check_kinds();
    expect_read(REG_ERR_LOG0, log_word(kind, node, ecc_detail(STATE_PLACE, state_table(ram))),
                $sformatf("%s in %s", kind.name(), ram.name()));
    apb_read(REG_ERR_LOG1, count);
    if (count != 1) tb_fail($sformatf("ERR_LOG1 counted %0d reports for one error in %s", count, ram.name()));
  endtask

  task automatic test_state_scrub();
    env.model.drain_interval = 963;
    apb_write(REG_STALL_LIMIT, 1088 * 963);
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    wait_cycles(1000);
    for (int r = 0; r <= int'(STATE_EXPECTED_CHECK); r++) begin
      scrub_case(state_ram_e'(r), 0);
      scrub_case(state_ram_e'(r), 1);
    end
    report_traffic("state_scrub");
  endtask

  // two error kinds in one read

  // One read finds a single-bit error in one copy and a double-bit error in the other, so
  // one unit reports ECC_SINGLE and ECC_DOUBLE in the same cycle. The single-bit fault is
  // armed before the setup picks the node, so it names the copy at every node. Only the flow
  // under test writes the RAM while it is armed.
  task automatic two_kinds_case(state_ram_e ram);
    int unsigned single_copy;
    int unsigned width;
    int unsigned node;
    int flip;
    int flip_a;
    int flip_b;
    int slot;
    string where;
    logic [31:0] count;

    single_copy = $urandom_range(1);
    width = state_code_width(ram);
    flip = $urandom_range(width - 1);
    flip_a = $urandom_range(width - 1);
    do flip_b = $urandom_range(width - 1); while (flip_b == flip_a);
    clear_errors();

    where = $sformatf("u_node.%s.gen_copy[%0d].u_ram", state_unit(ram), single_copy);
    slot = phk_fault_pkg::phk_fault_add(where, 0, 0, 0, flip, -1);
    if (slot < 0) tb_fail("no free fault slot");
    case (ram)
      STATE_SENT_HEAD, STATE_SENT_ACK, STATE_ACKED_HEAD, STATE_ACKED_ACK:
        state_admission(ram, 1 - single_copy, flip_a, flip_b, node);
      default: state_expected(ram, 1 - single_copy, flip_a, flip_b, node);
    endcase
    if (phk_fault_pkg::phk_fault_was_applied(slot) == 0) tb_fail($sformatf("no write reached %s", where));
    $display("%s: bit %0d in copy %0d, bits %0d %0d in copy %0d at node %0d", ram.name(), flip, single_copy, flip_a,
             flip_b, 1 - single_copy, node);

    env.model.ecc_single_at[node]++;
    env.model.ecc_double_at[node]++;
    env.model.kind(ERR_ECC_SINGLE, 1);
    env.model.kind(ERR_ECC_DOUBLE, 1);
    check_counters();
    check_kinds();
    expect_read(REG_ERR_LOG0, log_word(ERR_ECC_SINGLE, node, ecc_detail(STATE_PLACE, state_table(ram))),
                $sformatf("ERR_LOG0 after two kinds in %s", ram.name()));
    apb_read(REG_ERR_LOG1, count);
    if (count != 2) tb_fail($sformatf("ERR_LOG1 counted %0d reports for two kinds in one read of %s", count, ram.name()));
  endtask

  task automatic test_state_two_kinds();
    env.model.drain_interval = 963;
    apb_write(REG_STALL_LIMIT, 1088 * 963);
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    wait_cycles(1000);
    two_kinds_case(STATE_SENT_HEAD);
    two_kinds_case(STATE_ACKED_HEAD);
    two_kinds_case(STATE_EXPECTED_SELECT);
    report_traffic("state_two_kinds");
  endtask
