  // flow drain and reset beside running traffic

  localparam logic [APB_ADDR_W-1:0] DRAIN_FLOW_FENCE = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] DRAIN_STATUS_BASE = 16'h2000;
  localparam int unsigned DRAIN_STATUS_STRIDE = 8;
  localparam int unsigned DRAIN_MAX_FLITS = 24;
  localparam int unsigned DRAIN_LATER = 3;
  localparam int unsigned DRAIN_RESTART = 6;
  localparam int unsigned DRAIN_LEAD = 100;
  localparam int unsigned DRAIN_ATTEMPTS = 8;
  localparam int unsigned DRAIN_HOLD = 3000;

  int unsigned drain_src;
  int unsigned drain_dest;
  int unsigned drain_cls;
  bit drain_feeding;
  bit drain_pair_stopped;
  bit drain_source_paused;
  bit drain_dest_paused;
  bit drain_blocking;
  int unsigned drain_blocked;

  function automatic logic [31:0] drain_flow_word();
    logic [31:0] word;
    word = '0;
    word[5:0] = 6'(drain_src);
    word[13:8] = 6'(drain_dest);
    word[17:16] = 2'(drain_cls);
    return word;
  endfunction

  function automatic bit drain_pair(int unsigned src, int unsigned dest);
    return src == drain_src && dest == drain_dest;
  endfunction

  // Every source keeps two frames queued, to any destination and class but the flow under
  // test, which only the test itself sends.
  task automatic drain_feed();
    int unsigned dest;
    int unsigned cls;
    phk_tb_frame frame;
    while (drain_feeding) begin
      @(posedge clk);
      for (int p = 0; p < env.nodes; p++) begin
        if (env.drivers[p].pending.size() >= 2 || (drain_source_paused && p == int'(drain_src))) continue;
        do begin
          dest = $urandom_range(env.nodes - 1);
          cls = $urandom_range(NUM_CLASSES - 1);
        end while ((drain_pair(p, dest) && (drain_pair_stopped || cls == drain_cls))
                   || (drain_dest_paused && dest == drain_dest) || (drain_blocking && dest == drain_blocked));
        frame = env.generators[p].make_directed(p, dest, cls, $urandom_range(DRAIN_MAX_FLITS, 1),
                                                $urandom_range(KEEP_W, 1));
        env.send(frame);
      end
    end
  endtask

  function automatic longint drain_beats();
    longint total;
    total = 0;
    for (int p = 0; p < env.nodes; p++) total += env.monitors[p].beats;
    return total;
  endfunction

  task automatic read_drained_word(int unsigned src, int unsigned half, output logic [31:0] word);
    phk_tb_apb_request request;
    logic [APB_ADDR_W-1:0] addr;
    addr = DRAIN_STATUS_BASE + APB_ADDR_W'(DRAIN_STATUS_STRIDE * src + 4 * half);
    request = new(0, addr);
    apb_access(request);
    if (request.slverr) tb_fail($sformatf("DRAINED of node %0d at 0x%04h answered with PSLVERR", src, addr));
    if (apb_waits(request) > 16) tb_fail($sformatf("DRAINED read took %0d wait states", apb_waits(request)));
    word = request.rdata;
  endtask

  task automatic read_drained(int unsigned src, int unsigned dest, output bit drained);
    logic [31:0] word;
    read_drained_word(src, dest / 32, word);
    drained = word[dest % 32];
  endtask

  function automatic bit drain_unresolved(int unsigned src, int unsigned dest, bit any_dest);
    for (int d = 0; d < env.nodes; d++) begin
      if (!any_dest && d != int'(dest)) continue;
      for (int c = 0; c < NUM_CLASSES; c++)
        if (env.scoreboard.flows[env.scoreboard.key(src, d, c)].size() != 0) return 1;
    end
    return 0;
  endfunction

  function automatic bit drain_queued(int unsigned src, int unsigned dest, bit any_dest);
    phk_tb_axis_driver driver;
    driver = env.drivers[src];
    if (driver.current != null && (any_dest || driver.current.dest == dest)) return 1;
    foreach (driver.pending[i]) if (any_dest || driver.pending[i].dest == dest) return 1;
    return 0;
  endfunction

  // until the frames from src (to dest only, or to any destination) have all left the fabric
  task automatic drain_settle(int unsigned src, int unsigned dest, bit any_dest, string what);
    longint start;
    start = env.now;
    while (drain_queued(src, dest, any_dest) || drain_unresolved(src, dest, any_dest)) begin
      @(posedge clk);
      if (env.now - start > 20000) tb_fail($sformatf("%s did not leave the fabric", what));
    end
    wait_cycles(200);
  endtask

  task automatic drain_wait_delivered(phk_tb_frame frame, string what);
    longint start;
    start = env.now;
    while (!frame.delivered) begin
      @(posedge clk);
      if (env.now - start > 20000) tb_fail($sformatf("%s, %s, was not delivered", what, frame.describe()));
    end
  endtask

  function automatic phk_tb_frame drain_frame(int unsigned flits);
    return env.generators[drain_src].make_directed(drain_src, drain_dest, drain_cls, flits, $urandom_range(KEEP_W, 1));
  endfunction

  task automatic drain_source_fence(state_ram_e ram, bit held, output phk_tb_frame first);
    int slots[2];
    int flip_a;
    int flip_b;
    int unsigned width;
    phk_tb_frame second;

    width = state_code_width(ram);
    flip_a = $urandom_range(width - 1);
    do flip_b = $urandom_range(width - 1); while (flip_b == flip_a);

    // the fault takes the next write of the RAM, so the source's own traffic pauses
    drain_source_paused = 1;
    drain_settle(drain_src, drain_dest, 1, "traffic of the source");
    lost_arm(ram, drain_src, flip_a, flip_b, slots);
    first = drain_frame(held ? VC_DEPTH : $urandom_range(8, 1));
    env.send(first);
    if (!held) drain_wait_delivered(first, "first packet");
    lost_applied(ram, drain_src, slots, 2000);
    wait_cycles(50);

    env.model.fence(drain_src, drain_dest, drain_cls, 1);
    second = drain_frame($urandom_range(8, 1));
    env.send(second);
    wait_accepted(second, "second packet");
    wait_cycles(50);
    drain_source_paused = 0;
    $display("%s lost in both copies at node %0d, bits %0d %0d, flow %0d -> %0d class %0d fenced at cycle %0d",
             ram.name(), drain_src, flip_a, flip_b, drain_src, drain_dest, drain_cls, env.now);
  endtask

  // The select copy of table 4 is damaged by the advance of an open packet, matched by the
  // expected number it writes, which no other flow to the port reaches during the test. The
  // ordered packet right behind it reads the word at its decision. When the ordered packet
  // lands first, it waits ahead of the open one, the open packet's advance is overwritten
  // unread and the pair is sent again.
  task automatic drain_dest_fence();
    int slots[2];
    int flip_a;
    int flip_b;
    int unsigned sent;
    int unsigned width;
    bit fenced;
    logic [31:0] earlier;
    logic [31:0] later;
    phk_tb_frame frame;
    phk_tb_frame open_frame;
    phk_tb_frame ordered_frame;

    width = state_code_width(STATE_EXPECTED_SELECT);
    flip_a = $urandom_range(width - 1);
    do flip_b = $urandom_range(width - 1); while (flip_b == flip_a);

    // nothing of the source outstanding at the port, so the first of each pair goes open
    drain_pair_stopped = 1;
    drain_settle(drain_src, drain_dest, 0, "traffic from the source to the port");
    for (sent = 0; sent < DRAIN_LEAD; sent++) begin
      frame = drain_frame(1);
      env.send(frame);
    end
    drain_wait_delivered(frame, "lead packets");
    wait_cycles(300);

    fenced = 0;
    for (int attempt = 0; attempt < DRAIN_ATTEMPTS && !fenced; attempt++) begin
      read_counter(drain_dest, CNT_ECC_UNCORRECTED, earlier);
      for (int copy = 0; copy < 2; copy++) begin
        slots[copy] = phk_fault_pkg::phk_fault_add(state_ram_path(STATE_EXPECTED_SELECT, drain_dest, copy), 0, SEQ_W,
                                                   (sent + 1) % (1 << SEQ_W), flip_a, flip_b);
        if (slots[copy] < 0) tb_fail("no free fault slot");
      end
      open_frame = drain_frame(4);
      ordered_frame = drain_frame($urandom_range(4, 1));
      lost_free(ordered_frame);
      env.send(open_frame);
      env.send(ordered_frame);
      sent += 2;
      drain_wait_delivered(open_frame, "open packet");
      lost_applied(STATE_EXPECTED_SELECT, drain_dest, slots, 2000);
      wait_cycles(300);
      read_counter(drain_dest, CNT_ECC_UNCORRECTED, later);
      fenced = later != earlier;
      if (fenced && ordered_frame.delivered)
        tb_fail($sformatf("%s was delivered although its decision fenced the flow", ordered_frame.describe()));
      if (!fenced && !ordered_frame.delivered)
        tb_fail($sformatf("%s was not delivered and nothing was counted", ordered_frame.describe()));
      $display("attempt %0d: ordered packet %s", attempt, fenced ? "found the lost word" : "landed first");
    end
    if (!fenced) tb_fail($sformatf("no ordered decision read the damaged word in %0d attempts", DRAIN_ATTEMPTS));
    env.model.ecc_double_at[drain_dest]++;
    drain_pair_stopped = 0;
    $display("expected number of flow %0d -> %0d class %0d lost at node %0d, bits %0d %0d, fenced at cycle %0d",
             drain_src, drain_dest, drain_cls, drain_dest, flip_a, flip_b, env.now);
  endtask

  // later frames of the fenced flow, one at a time so that each is sent open
  task automatic drain_later(bit at_dest);
    phk_tb_frame frame;
    for (int i = 0; i < DRAIN_LATER; i++) begin
      frame = drain_frame($urandom_range(12, 1));
      if (at_dest) lost_retire(frame);
      env.send(frame);
      wait_accepted(frame, "later frame");
      wait_cycles(300);
    end
  endtask

  task automatic drain_seen_fence(int unsigned node, logic [15:0] detail);
    logic [31:0] status;
    logic [31:0] value;
    longint start;
    start = env.now;
    do begin
      apb_read(REG_IRQ_STATUS, status);
      if (env.now - start > 5000) tb_fail("no FLOW_FENCED event was raised");
    end while (!status[LOST_FENCED_KIND]);
    apb_read(REG_ERR_LOG0, value);
    if (value !== lost_log(LOST_FENCED_KIND, node, detail))
      tb_fail($sformatf("ERR_LOG0 %08h, expected the fence start %08h", value, lost_log(LOST_FENCED_KIND, node, detail)));
  endtask

  function automatic void drain_take_back(int unsigned src, int unsigned dest);
    phk_tb_frame kept[$];
    foreach (env.drivers[src].pending[i])
      if (env.drivers[src].pending[i].dest != dest) kept.push_back(env.drivers[src].pending[i]);
    env.drivers[src].pending = kept;
  endfunction

  // The line card stops every class from the source to the port. Frames already queued at
  // the line card are taken back, and the frame being sent finishes.
  task automatic drain_stop_pair();
    longint start;
    drain_pair_stopped = 1;
    drain_take_back(drain_src, drain_dest);
    start = env.now;
    while (env.drivers[drain_src].current != null && env.drivers[drain_src].current.dest == drain_dest) begin
      @(posedge clk);
      if (env.now - start > 5000) tb_fail("the frame to the port did not finish");
    end
    wait_cycles(200);
  endtask

  task automatic drain_poll(longint limit, output longint polls, output longint waited);
    bit drained;
    longint start;
    start = env.now;
    polls = 0;
    do begin
      read_drained(drain_src, drain_dest, drained);
      polls++;
      if (env.now - start > limit)
        tb_fail($sformatf("DRAINED bit %0d of node %0d still reads 0 after %0d cycles", drain_dest, drain_src, limit));
    end while (!drained);
    waited = env.now - start;
  endtask

  // Every read of the status while a packet of the flow waits for region space at the stopped
  // sink must show the pair as not drained, because that packet is not yet appended.
  task automatic drain_poll_held(phk_tb_frame held_frame);
    bit drained;
    longint start;
    longint polls;
    start = env.now;
    polls = 0;
    while (env.now - start < DRAIN_HOLD) begin
      read_drained(drain_src, drain_dest, drained);
      polls++;
      if (drained)
        tb_fail($sformatf("DRAINED bit %0d of node %0d reads 1 while %s is held in the fabric", drain_dest, drain_src,
                          held_frame.describe()));
      if (held_frame.t_first_out >= 0) tb_fail($sformatf("%s left the stopped sink", held_frame.describe()));
    end
    $display("DRAINED read 0 in all %0d reads over %0d cycles while the packet was held", polls, DRAIN_HOLD);
  endtask

  // the sink of the port stopped with nothing of the port in the fabric, so that a packet
  // longer than the output stage reads ahead stays unacknowledged there
  task automatic drain_block_port();
    longint start;
    drain_dest_paused = 1;
    for (int p = 0; p < env.nodes; p++) drain_take_back(p, drain_dest);
    start = env.now;
    for (int p = 0; p < env.nodes; p++) begin
      while (drain_queued(p, drain_dest, 0) || drain_unresolved(p, drain_dest, 0)) begin
        @(posedge clk);
        if (env.now - start > 20000) tb_fail("traffic to the port did not leave the fabric");
      end
    end
    wait_cycles(200);
    env.sinks[drain_dest].mode = SINK_DEAD;
    env.scoreboard.draining[drain_dest] = 0;
  endtask

  task automatic test_state_drain();
    int unsigned table_number;
    int unsigned avoid[$];
    bit held;
    bit at_dest;
    longint polls;
    longint waited;
    longint mark;
    logic [31:0] word;
    longint rate_before;
    longint rate_during;
    longint rate_after;
    longint span_before;
    longint span_during;
    longint span_after;
    logic [31:0] reports;
    phk_tb_frame first;
    phk_tb_frame frame;
    phk_tb_frame restart[$];
    state_ram_e ram;

    if ($test$plusargs("ingress") || $test$plusargs("unacked")) begin
      drain_pending_case($test$plusargs("ingress"));
      return;
    end
    if (!$value$plusargs("table=%d", table_number)) table_number = 0;
    held = $test$plusargs("held");
    if (!(table_number inside {0, 1, 4}) || (held && table_number != 0))
      tb_fail($sformatf("no drain case for table %0d%s", table_number, held ? " with a held packet" : ""));
    at_dest = table_number == 4;
    ram = table_number == 0 ? STATE_SENT_HEAD : table_number == 1 ? STATE_ACKED_HEAD : STATE_EXPECTED_SELECT;

    // the sink of a held packet stops for longer than the reset stall limit
    apb_write(REG_STALL_LIMIT, 1088 * 963);
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    env.model.drain_interval = 1;
    wait_cycles(100);
    for (int n = 0; n < env.nodes; n++) begin
      read_drained_word(n, 0, word);
      if (word !== (env.nodes >= 32 ? 32'hFFFF_FFFF : (32'd1 << env.nodes) - 1))
        tb_fail($sformatf("DRAINED of node %0d reads %08h after reset", n, word));
      read_drained_word(n, 1, word);
      if (word !== (env.nodes > 32 ? 32'hFFFF_FFFF : 32'd0))
        tb_fail($sformatf("second DRAINED word of node %0d reads %08h after reset", n, word));
    end
    clear_all_counters();
    clear_errors();

    drain_src = $urandom_range(env.nodes - 1);
    avoid = '{drain_src};
    drain_dest = other_node(avoid);
    drain_cls = $urandom_range(NUM_CLASSES - 1);
    $display("flow %0d -> %0d class %0d, table %0d%s", drain_src, drain_dest, drain_cls, table_number,
             held ? ", a packet held at the stopped sink" : "");

    drain_feeding = 1;
    drain_pair_stopped = 0;
    drain_source_paused = 0;
    drain_dest_paused = 0;
    drain_blocking = 0;
    fork
      drain_feed();
    join_none
    wait_cycles(2000);
    mark = env.now;
    rate_before = drain_beats();
    wait_cycles(2000);
    span_before = env.now - mark;
    rate_before = drain_beats() - rate_before;

    // the fence
    if (held) drain_block_port();
    mark = env.now;
    rate_during = drain_beats();
    if (at_dest) drain_dest_fence();
    else drain_source_fence(ram, held, first);
    drain_later(at_dest);
    env.model.kind(ERR_FLOW_FENCED, 1);
    env.model.kind(ERR_ECC_DOUBLE, 1);
    if (at_dest) env.model.kind(ERR_EGRESS_DROP, 0);
    if (at_dest) drain_seen_fence(drain_dest, fence_detail(drain_src, drain_cls, 1, table_number));
    else drain_seen_fence(drain_src, fence_detail(drain_dest, drain_cls, 1, table_number));

    // the procedure
    drain_stop_pair();
    apb_write(DRAIN_FLOW_FENCE, drain_flow_word());
    expect_read(DRAIN_FLOW_FENCE, drain_flow_word(), "FLOW_FENCE");
    if (held) begin
      drain_poll_held(first);
      env.sinks[drain_dest].mode = SINK_ALWAYS;
      env.scoreboard.resume(drain_dest, env.now);
    end
    drain_poll(40000, polls, waited);
    $display("DRAINED bit %0d of node %0d read 1 after %0d reads over %0d cycles", drain_dest, drain_src, polls, waited);
    apb_write(LOST_FLOW_RESET, drain_flow_word());
    expect_read(LOST_FLOW_RESET, drain_flow_word(), "FLOW_RESET");
    env.model.fence(drain_src, drain_dest, drain_cls, 0);
    env.scoreboard.retire_only.delete();
    env.scoreboard.free_early.delete();
    span_during = env.now - mark;
    rate_during = drain_beats() - rate_during;
    wait_cycles(10);
    drain_dest_paused = 0;

    // The second frame after the reset follows the first at once, so it is normally sent
    // ordered while the first is outstanding. The other classes to the port start again
    // behind it.
    wait_cycles(200);
    apb_read(REG_ERR_LOG1, reports);
    mark = env.now;
    rate_after = drain_beats();
    for (int i = 0; i < DRAIN_RESTART; i++) begin
      frame = drain_frame(i < 2 ? $urandom_range(4, 1) : $urandom_range(DRAIN_MAX_FLITS, 1));
      restart.push_back(frame);
      env.send(frame);
      if (i == 1) begin
        wait_accepted(frame, "second frame after FLOW_RESET");
        drain_pair_stopped = 0;
      end
      if (i >= 1) wait_cycles($urandom_range(100));
    end
    foreach (restart[i]) drain_wait_delivered(restart[i], $sformatf("frame %0d after FLOW_RESET", i));
    wait_cycles(500);
    span_after = env.now - mark;
    rate_after = drain_beats() - rate_after;
    expect_read(REG_ERR_LOG1, reports, "ERR_LOG1 after FLOW_RESET");

    // the rest drains, every other flow whole and in order
    drain_feeding = 0;
    wait_traffic();
    drain(40000);
    // every later head of a fenced flow reads the lost word again
    if (!at_dest) env.model.ecc_double_at[drain_src] += env.model.fenced_drops[drain_src];
    else env.model.ecc_double_at[drain_dest] += DRAIN_LATER;
    lost_counters();
    lost_kinds(1, 1);
    $display("beats delivered per cycle over all ports: %.3f before the fence, %.3f from the fence to the reset, %.3f after",
             real'(rate_before) / real'(span_before), real'(rate_during) / real'(span_during),
             real'(rate_after) / real'(span_after));
    $display("flow %0d -> %0d class %0d delivered %0d frames in order after FLOW_RESET", drain_src, drain_dest,
             drain_cls, restart.size());
    report_traffic("state_drain");
  endtask

  // frames of the flow held ahead of admission or unacknowledged across the procedure

  localparam int unsigned DRAIN_LEAD_FRAMES = 3;
  localparam int unsigned DRAIN_RELEASE = 3000;
  localparam int unsigned DRAIN_OUTPUT_BEATS = 5;

  longint drain_released_at;
  longint drain_first_out;
  longint drain_port_beats;

`ifdef PHK_UNIT_PROBES
  import "DPI-C" function int phk_landing_at(input int unsigned node, input int place, output int src, output int cls,
                                             output int seq, output int mode);
`endif

  // sequence numbers of the heads of one flow landed at its port since the last clear
  function automatic void landed_numbers(int unsigned src, int unsigned dest, int unsigned cls, ref int numbers[$]);
    int head_src;
    int head_cls;
    int seq;
    int mode;
    numbers.delete();
`ifdef PHK_UNIT_PROBES
    for (int place = 0; phk_landing_at(dest, place, head_src, head_cls, seq, mode) != 0; place++)
      if (head_src == int'(src) && head_cls == int'(cls)) numbers.push_back(seq);
`else
    tb_fail("this bench is built without the landing probe");
`endif
  endfunction

  function automatic void clear_landed();
`ifdef PHK_UNIT_PROBES
    phk_landing_clear();
`else
    tb_fail("this bench is built without the landing probe");
`endif
  endfunction

  // The heads landed since the clear must carry the numbers 0 to count - 1, each once. A
  // reserved head can land ahead of its predecessor, so the order is not checked here.
  task automatic expect_numbers(int unsigned src, int unsigned dest, int unsigned cls, int unsigned count, string what);
    int numbers[$];
    bit taken[$];
    string text;
    landed_numbers(src, dest, cls, numbers);
    text = "";
    foreach (numbers[i]) text = {text, $sformatf(" %0d", numbers[i])};
    $display("%s: flow %0d -> %0d class %0d landed with numbers%s, %0d heads of %0d", what, src, dest, cls, text,
             numbers.size(), count);
    if (numbers.size() != count)
      tb_fail($sformatf("%s: %0d heads of the flow landed, expected %0d (numbers%s)", what, numbers.size(), count, text));
    for (int i = 0; i < count; i++) taken.push_back(0);
    foreach (numbers[i]) begin
      if (numbers[i] < 0 || numbers[i] >= int'(count) || taken[numbers[i]])
        tb_fail($sformatf("%s: heads landed with numbers%s, expected 0 to %0d once each", what, text, count - 1));
      taken[numbers[i]] = 1;
    end
  endtask

  task automatic read_drained_at(int unsigned src, int unsigned dest, output bit drained, output longint setup);
    phk_tb_apb_request request;
    logic [APB_ADDR_W-1:0] addr;
    addr = DRAIN_STATUS_BASE + APB_ADDR_W'(DRAIN_STATUS_STRIDE * src + 4 * (dest / 32));
    request = new(0, addr);
    apb_access(request);
    if (request.slverr) tb_fail($sformatf("DRAINED of node %0d at 0x%04h answered with PSLVERR", src, addr));
    drained = request.rdata[dest % 32];
    setup = request.t_start;
  endtask

  // traffic to the port leaves the fabric and its sink stops
  task automatic drain_quiet_port(int unsigned port);
    longint start;
    for (int p = 0; p < env.nodes; p++) drain_take_back(p, port);
    start = env.now;
    for (int p = 0; p < env.nodes; p++) begin
      while (drain_queued(p, port, 0) || drain_unresolved(p, port, 0)) begin
        @(posedge clk);
        if (env.now - start > 20000) tb_fail($sformatf("traffic to port %0d did not leave the fabric", port));
      end
    end
    wait_cycles(200);
    env.sinks[port].mode = SINK_DEAD;
    env.scoreboard.draining[port] = 0;
  endtask

  // the stopped sink of the flow's port trickles again after a fixed time
  task automatic drain_release_later(int unsigned cycles);
    longint beats;
    wait_cycles(cycles);
    env.sinks[drain_dest].mode = SINK_RANDOM;
    env.sinks[drain_dest].ready_pct = 10;
    env.sinks[drain_dest].max_low = 7;
    env.model.drain_interval = env.sinks[drain_dest].drain_interval();
    env.scoreboard.resume(drain_dest, env.now);
    drain_released_at = env.now;
    beats = env.monitors[drain_dest].beats;
    while (env.monitors[drain_dest].beats == beats) @(posedge clk);
    drain_first_out = env.now;
  endtask

  task automatic drain_write_flow(logic [APB_ADDR_W-1:0] addr, string name);
    apb_write(addr, drain_flow_word());
    expect_read(addr, drain_flow_word(), name);
  endtask

  // Frames of the flow to the port, one at a time, so that the flow has numbers behind it.
  task automatic drain_lead();
    phk_tb_frame frame;
    for (int i = 0; i < DRAIN_LEAD_FRAMES; i++) begin
      frame = drain_frame($urandom_range(8, 1));
      env.send(frame);
      drain_wait_delivered(frame, "lead frame");
      wait_cycles(100);
    end
  endtask

  // A one-flit frame of the flow follows a packet of the source that waits at admission for
  // space at a third port whose sink is stopped, so the frame is accepted but stays in the
  // ingress buffer through the whole procedure. The source fills its share of 12 pages and the
  // pool of 74 there with seven 48-flit packets and one of 8 flits, none of them acknowledged,
  // and the 1-flit packet after them finds no page free and no grant that could cover it. The
  // source asks ahead each time a send leaves less than 12 free, and leases that other sources
  // kept from the traffic before are recalled, so it ends holding 86 pages whatever lease it
  // started with. How many requests that takes, and which packets wait for them, depends on
  // that lease and on the grant times, so only the modes and the last wait are exact.
  task automatic drain_hold_ingress(output phk_tb_frame target, output phk_tb_frame blocker);
    int unsigned avoid[$];
    int unsigned blocked_cls;
    longint start;
    logic [31:0] modes_before[4];
    logic [31:0] modes_after[4];
    logic [31:0] packets_before;
    logic [31:0] packets_after;
    phk_tb_frame fill[$];

    avoid = '{drain_src, drain_dest};
    drain_blocked = other_node(avoid);
    blocked_cls = $urandom_range(NUM_CLASSES - 1);
    $display("third port %0d, class %0d, stopped", drain_blocked, blocked_cls);
    drain_blocking = 1;
    drain_source_paused = 1;
    drain_quiet_port(drain_blocked);
    drain_settle(drain_src, drain_dest, 1, "traffic of the source");

    read_modes(drain_src, modes_before);
    read_counter(drain_src, CNT_RX_PACKETS, packets_before);
    for (int i = 0; i < 8; i++) begin
      fill.push_back(env.generators[drain_src].make_directed(drain_src, drain_blocked, blocked_cls,
                                                             i < 7 ? 4 * share_pages(NODES) : 8, KEEP_W));
      env.send(fill[i]);
    end
    wait_accepted(fill[7], "last packet into the space at the stopped port");
    wait_cycles(200);

    blocker = env.generators[drain_src].make_directed(drain_src, drain_blocked, blocked_cls, 1, KEEP_W);
    target = drain_frame(1);
    env.send(blocker);
    env.send(target);
    start = env.now;
    while (target.t_first_in < 0) begin
      @(posedge clk);
      if (env.now - start > 50)
        tb_fail($sformatf("%s was not accepted right behind the waiting packet", target.describe()));
    end
    wait_cycles(200);

    read_modes(drain_src, modes_after);
    read_counter(drain_src, CNT_RX_PACKETS, packets_after);
    $display("held frame accepted at cycle %0d, %0d cycles after the waiting packet", target.t_first_in,
             target.t_first_in - blocker.t_first_in);
    if (fill[0].t_first_out >= 0) tb_fail($sformatf("%s left the stopped sink", fill[0].describe()));
    $display("node %0d to the stopped port: %0d open, %0d ordered, %0d requests, %0d waits", drain_src,
             modes_after[0] - modes_before[0], modes_after[1] - modes_before[1], modes_after[2] - modes_before[2],
             modes_after[3] - modes_before[3]);
    if (modes_after[0] - modes_before[0] != 1 || modes_after[1] - modes_before[1] != 7
        || modes_after[3] - modes_before[3] < 1)
      tb_fail($sformatf("node %0d sent %0d open and %0d ordered packets to the stopped port with %0d requests and %0d waits, expected 1, 7 and a wait",
                        drain_src, modes_after[0] - modes_before[0], modes_after[1] - modes_before[1],
                        modes_after[2] - modes_before[2], modes_after[3] - modes_before[3]));
    // the ingress counts a packet as it hands it to admission
    if (packets_after - packets_before != 9)
      tb_fail($sformatf("node %0d handed %0d packets to admission, expected 9 with the held frame still in the ingress",
                        drain_src, packets_after - packets_before));
  endtask

  // A packet of the flow a landing VC long is held at the stopped sink of the port, more than
  // the output stage reads ahead, and a short one right behind it is sent ordered, so neither
  // is acknowledged until the sink runs.
  task automatic drain_hold_unacked(output phk_tb_frame held, output phk_tb_frame follower);
    drain_dest_paused = 1;
    drain_quiet_port(drain_dest);
    drain_port_beats = env.monitors[drain_dest].beats;
    held = drain_frame(VC_DEPTH);
    env.send(held);
    wait_accepted(held, "held packet");
    wait_cycles(100);
    follower = drain_frame($urandom_range(4, 1));
    env.send(follower);
    wait_accepted(follower, "packet behind the held one");
    wait_cycles(200);
    if (held.t_first_out >= 0) tb_fail($sformatf("%s left the stopped sink", held.describe()));
  endtask

  // Every read of the bit before the sink takes its first beat after the release must give
  // 0, because no acknowledgement of the held packet can return before its delivery, and the
  // read that gives 1 must come after both packets have landed. Both are acknowledged as
  // their last flits leave the store, so at that read at most the output stage is still to
  // come at the port, which carries nothing else.
  task automatic drain_poll_unacked(phk_tb_frame held, phk_tb_frame follower, output longint polls,
                                    output longint waited);
    bit drained;
    longint setup;
    longint start;
    longint remaining;
    int numbers[$];
    start = env.now;
    polls = 0;
    do begin
      read_drained_at(drain_src, drain_dest, drained, setup);
      polls++;
      if (drained && polls == 1)
        tb_fail($sformatf("DRAINED bit %0d of node %0d reads 1 at the first read with two packets unacknowledged",
                          drain_dest, drain_src));
      if (drained && (drain_first_out < 0 || drain_first_out > setup))
        tb_fail($sformatf("DRAINED bit %0d of node %0d reads 1 at the read set up at cycle %0d, before the stopped sink took a beat",
                          drain_dest, drain_src, setup));
      if (drained) begin
        landed_numbers(drain_src, drain_dest, drain_cls, numbers);
        if (numbers.size() != 2)
          tb_fail($sformatf("DRAINED bit %0d of node %0d reads 1 with %0d of the 2 unacknowledged heads landed",
                            drain_dest, drain_src, numbers.size()));
        remaining = held.beats + follower.beats - (env.monitors[drain_dest].beats - drain_port_beats);
        $display("DRAINED read 1 with %0d beats of the two packets not yet taken at the port", remaining);
        if (remaining > DRAIN_OUTPUT_BEATS)
          tb_fail($sformatf("DRAINED bit %0d of node %0d reads 1 with %0d beats of the flow still to come at the port, more than the output stage holds",
                            drain_dest, drain_src, remaining));
      end
      if (env.now - start > 40000)
        tb_fail($sformatf("DRAINED bit %0d of node %0d still reads 0 after 40000 cycles", drain_dest, drain_src));
    end while (!drained);
    waited = env.now - start;
  endtask

  task automatic drain_pending_case(bit ingress);
    int unsigned avoid[$];
    longint polls;
    longint waited;
    phk_tb_frame target;
    phk_tb_frame blocker;
    phk_tb_frame follower;
    phk_tb_frame frame;
    phk_tb_frame restart[$];
    int numbers[$];
    string text;

    apb_write(REG_STALL_LIMIT, 1088 * 963);
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    env.model.drain_interval = 1;
    wait_cycles(100);
    clear_all_counters();
    clear_errors();

    drain_src = $urandom_range(env.nodes - 1);
    avoid = '{drain_src};
    drain_dest = other_node(avoid);
    drain_cls = $urandom_range(NUM_CLASSES - 1);
    $display("flow %0d -> %0d class %0d, %s", drain_src, drain_dest, drain_cls,
             ingress ? "a frame held ahead of admission" : "two packets unacknowledged at the stopped sink");
    drain_feeding = 1;
    drain_pair_stopped = 0;
    drain_source_paused = 0;
    drain_dest_paused = 0;
    drain_blocking = 0;
    drain_released_at = -1;
    drain_first_out = -1;
    fork
      drain_feed();
    join_none
    wait_cycles(2000);
    drain_lead();
    clear_landed();

    // the hold
    if (ingress) drain_hold_ingress(target, blocker);
    else drain_hold_unacked(target, follower);

    // steps 1 to 4
    drain_stop_pair();
    drain_write_flow(DRAIN_FLOW_FENCE, "FLOW_FENCE");
    env.model.fence(drain_src, drain_dest, drain_cls, 1);
    if (ingress) begin
      drain_poll(40000, polls, waited);
    end else begin
      fork
        drain_release_later(DRAIN_RELEASE);
      join_none
      drain_poll_unacked(target, follower, polls, waited);
    end
    $display("DRAINED bit %0d of node %0d read 1 after %0d reads over %0d cycles", drain_dest, drain_src, polls, waited);
    if (!ingress)
      $display("sink released %0d cycles and its first beat taken %0d cycles after the first read",
               drain_released_at - (env.now - waited), drain_first_out - (env.now - waited));
    if (ingress) begin
      landed_numbers(drain_src, drain_dest, drain_cls, numbers);
      if (numbers.size() != 0 || target.t_first_out >= 0)
        tb_fail($sformatf("%s reached the port before FLOW_RESET", target.describe()));
    end
    drain_write_flow(LOST_FLOW_RESET, "FLOW_RESET");
    env.model.fence(drain_src, drain_dest, drain_cls, 0);
    clear_landed();
    wait_cycles(16);

    // step 5
    apb_write(REG_ERR_LOG0, 0);
    wait_cycles(10);
    for (int i = 0; i < DRAIN_RESTART; i++) begin
      frame = drain_frame(i < 2 ? $urandom_range(4, 1) : $urandom_range(DRAIN_MAX_FLITS, 1));
      restart.push_back(frame);
      env.send(frame);
    end
    if (ingress) begin
      wait_cycles(300);
      if (target.t_first_out >= 0)
        tb_fail($sformatf("%s was delivered while the packet ahead of it waited", target.describe()));
      landed_numbers(drain_src, drain_dest, drain_cls, numbers);
      if (numbers.size() != 0) tb_fail($sformatf("%s landed while the packet ahead of it waited", target.describe()));
      env.sinks[drain_blocked].mode = SINK_ALWAYS;
      env.scoreboard.resume(drain_blocked, env.now);
      // the held frame was ready to go all along, so its bound restarts with the third port
      env.scoreboard.resume(drain_dest, env.now);
      drain_wait_delivered(blocker, "waiting packet");
    end else begin
      env.sinks[drain_dest].mode = SINK_ALWAYS;
    end
    drain_wait_delivered(target, ingress ? "held frame" : "held packet");
    if (!ingress) drain_wait_delivered(follower, "packet behind the held one");
    foreach (restart[i]) drain_wait_delivered(restart[i], $sformatf("frame %0d after FLOW_RESET", i));
    foreach (restart[i])
      if (restart[i].t_first_out < target.t_first_out || (!ingress && restart[i].t_first_out < follower.t_first_out))
        tb_fail($sformatf("%s after FLOW_RESET was delivered ahead of a packet sent before it", restart[i].describe()));
    text = "";
    foreach (restart[i]) text = {text, $sformatf(" %0d", restart[i].beats)};
    $display("frames after FLOW_RESET delivered with%s beats", text);
    wait_cycles(500);
    expect_read(REG_ERR_LOG1, 0, "ERR_LOG1 after FLOW_RESET");
    drain_pair_stopped = 0;
    drain_source_paused = 0;
    drain_dest_paused = 0;
    drain_blocking = 0;

    // the rest drains, every other flow whole and in order
    drain_feeding = 0;
    wait_traffic();
    drain(40000);
    lost_counters();
    lost_kinds(0, 0);
    $display("flow %0d -> %0d class %0d delivered %0d frames in order after FLOW_RESET", drain_src, drain_dest,
             drain_cls, restart.size() + (ingress ? 1 : 0));

    // the numbers are checked last so that a miss does not hide the checks at the ports
    expect_numbers(drain_src, drain_dest, drain_cls, ingress ? DRAIN_RESTART + 1 : DRAIN_RESTART, "after FLOW_RESET");
    report_traffic("state_drain");
  endtask

  // deep drain counts at a stopped sink

  localparam int unsigned DEEP_OUTPUT_STAGE = 5;
  localparam int unsigned DEEP_BURST_LEAD = 40;
  localparam int unsigned DEEP_FILL_FRAMES = 800;
  localparam int unsigned DEEP_BLOCKED = 1500;
  localparam int unsigned DEEP_SETTLE = 100;
  localparam int unsigned DEEP_HOLD_READS = 8;
  localparam int unsigned DEEP_ACK_LIMIT = 2000;

  int unsigned deep_src;
  int unsigned deep_dest;
  longint deep_sent_base;
  longint deep_frames_base;
  int unsigned deep_extra;

  task automatic deep_sent(output longint sent);
    logic [31:0] modes[4];
    read_modes(deep_src, modes);
    sent = longint'(modes[0]) + longint'(modes[1]) - deep_sent_base;
  endtask

  function automatic longint deep_delivered();
    return env.monitors[deep_dest].frames - deep_frames_base;
  endfunction

  // One cycle of TREADY at a time until the stopped sink takes one frame. Every frame of the
  // test is one beat, so a pulse takes at most one.
  task automatic deep_take_one();
    longint frames;
    longint start;
    frames = env.monitors[deep_dest].frames;
    start = env.now;
    while (env.monitors[deep_dest].frames == frames) begin
      if (env.now - start > 1000) tb_fail($sformatf("port %0d presented no frame within 1000 cycles", deep_dest));
      if (!m_axis_tvalid[deep_dest]) begin
        @(posedge clk);
        continue;
      end
      @(negedge clk);
      env.sinks[deep_dest].mode = SINK_ALWAYS;
      @(negedge clk);
      env.sinks[deep_dest].mode = SINK_DEAD;
      wait_cycles(2);
    end
    if (env.monitors[deep_dest].frames != frames + 1)
      tb_fail($sformatf("port %0d took %0d frames on one pulse", deep_dest, env.monitors[deep_dest].frames - frames));
  endtask

  // Reads of bit d while a sent packet cannot have been read from the store must give 0. A
  // packet is acknowledged when it is read, and at most 5 read packets wait in the output
  // stage, so with sent - delivered above 5 at least one is unacknowledged.
  task automatic deep_expect_held(longint sent, string when);
    bit drained;
    longint slack;
    slack = DEEP_OUTPUT_STAGE + deep_extra;
    if (sent - deep_delivered() <= slack) return;
    read_drained(deep_src, deep_dest, drained);
    if (drained)
      tb_fail($sformatf("DRAINED bit %0d of node %0d reads 1 %s, with %0d packets sent, %0d delivered, at least %0d unacknowledged",
                        deep_dest, deep_src, when, sent, deep_delivered(), sent - deep_delivered() - slack));
  endtask

  // Once every sent packet is delivered, all of them are acknowledged.
  task automatic deep_expect_drained(string when, output longint waited);
    bit drained;
    longint start;
    start = env.now;
    do begin
      read_drained(deep_src, deep_dest, drained);
      if (env.now - start > DEEP_ACK_LIMIT)
        tb_fail($sformatf("DRAINED bit %0d of node %0d still reads 0 %0d cycles %s", deep_dest, deep_src,
                          DEEP_ACK_LIMIT, when));
    end while (!drained);
    waited = env.now - start;
  endtask

  // A burst of one-beat frames in the four classes in turn, sent back to back into the space
  // of the source at the stopped port, its share of 12 pages and the pool of 74, 43 packets of
  // 2 pages. A target of zero keeps frames coming until the source stops accepting them.
  task automatic deep_stage(int unsigned target);
    int unsigned count;
    longint total;
    longint sent;
    longint start;
    longint last_taken;
    longint taken;
    longint waited;
    longint depth;
    longint reads;
    logic [31:0] modes[4];
    phk_tb_frame frames[$];
    phk_tb_frame kept[$];

    // stage start, fabric idle
    wait_cycles(200);
    read_modes(deep_src, modes);
    deep_sent_base = longint'(modes[0]) + longint'(modes[1]);
    deep_frames_base = env.monitors[deep_dest].frames;
    env.sinks[deep_dest].mode = SINK_DEAD;
    env.scoreboard.draining[deep_dest] = 0;
    wait_cycles(10);

    // burst
    count = target == 0 ? DEEP_FILL_FRAMES : DEEP_OUTPUT_STAGE + target;
    for (int i = 0; i < int'(count); i++) begin
      frames.push_back(env.generators[deep_src].make_directed(deep_src, deep_dest, i % NUM_CLASSES, 1,
                                                              $urandom_range(KEEP_W, 1)));
      env.send(frames[$]);
    end
    start = env.now;
    last_taken = env.now;
    taken = 0;
    while (env.drivers[deep_src].busy()) begin
      @(posedge clk);
      if (env.drivers[deep_src].frames_done != taken) begin
        taken = env.drivers[deep_src].frames_done;
        last_taken = env.now;
      end
      if (env.now - last_taken > DEEP_BLOCKED) break;
    end
    if (target != 0 && env.drivers[deep_src].busy())
      tb_fail($sformatf("node %0d stopped accepting after %0d of %0d frames", deep_src,
                        count - env.drivers[deep_src].pending.size() - 1, count));

    // the frame being presented stays, the rest go back to the line card
    drain_take_back(deep_src, deep_dest);
    foreach (frames[i]) if (frames[i].t_first_in >= 0 || frames[i] == env.drivers[deep_src].current) kept.push_back(frames[i]);
    frames = kept;
    total = frames.size();
    wait_cycles(DEEP_SETTLE);

    // hold at depth
    deep_sent(sent);
    read_modes(deep_src, modes);
    depth = sent - DEEP_OUTPUT_STAGE;
    $display("stage %0d: %0d frames, %0d sent (%0d open, %0d ordered, %0d requests, %0d waits), at least %0d unacknowledged",
             target, total, sent, modes[0], modes[1], modes[2], modes[3], depth);
    if (target == 0 && (sent < 43 || sent > 48))
      tb_fail($sformatf("node %0d sent %0d packets of 2 pages to the stopped port, its 86 pages allow 43 and the output stage 5 more",
                        deep_src, sent));
    if (target != 0 && depth < target)
      tb_fail($sformatf("only %0d packets are held unacknowledged, %0d wanted", depth, target));
    for (int i = 0; i < DEEP_HOLD_READS; i++) begin
      deep_expect_held(sent, "at the stopped sink");
      wait_cycles($urandom_range(50));
    end

    // one frame at a time, while more than the output stage is undelivered
    reads = 0;
    while (deep_delivered() < total) begin
      if (sent == total && total - deep_delivered() <= DEEP_OUTPUT_STAGE + deep_extra) break;
      deep_take_one();
      wait_cycles(DEEP_SETTLE);
      if (sent < total) deep_sent(sent);
      deep_expect_held(sent, $sformatf("after %0d deliveries", deep_delivered()));
      reads++;
    end

    // the rest at full rate
    env.sinks[deep_dest].mode = SINK_ALWAYS;
    env.scoreboard.resume(deep_dest, env.now);
    start = env.now;
    while (deep_delivered() < total) begin
      @(posedge clk);
      if (env.now - start > 20000) tb_fail($sformatf("%0d of %0d frames delivered", deep_delivered(), total));
    end
    foreach (frames[i]) if (!frames[i].delivered) tb_fail($sformatf("%s was not delivered", frames[i].describe()));
    deep_expect_drained("after every frame was delivered", waited);
    $display("stage %0d: %0d steps of one frame, read 1 %0d cycles after the last delivery", target, reads, waited);
  endtask

  // The flow runs corner to corner, the longest escape path of the mesh, and all four classes
  // share the count of the destination.
  task automatic test_drain_deep();
    int unsigned corners[4];
    int unsigned pick;
    int unsigned targets[4];
    logic [31:0] word;
    longint waited;

    // A positive extra only weakens the check that reads must give 0.
    if (!$value$plusargs("extra=%d", deep_extra)) deep_extra = 0;
    corners = '{0, env.mesh_x - 1, env.nodes - env.mesh_x, env.nodes - 1};
    pick = $urandom_range(3);
    deep_src = corners[pick];
    deep_dest = corners[3 - pick];
    $display("flow %0d -> %0d, %0d hops", deep_src, deep_dest, env.model.hops(deep_src, deep_dest));

    // no discard at the stopped sink
    apb_write(REG_STALL_LIMIT, 0);
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    env.model.drain_interval = 1;
    wait_cycles(100);
    read_drained_word(deep_src, 0, word);
    if (word !== (env.nodes >= 32 ? 32'hFFFF_FFFF : (32'd1 << env.nodes) - 1))
      tb_fail($sformatf("DRAINED of node %0d reads %08h after reset", deep_src, word));

    targets = '{10, 25, 40, 0};
    foreach (targets[i]) deep_stage(targets[i]);

    drain(40000);
    check_counters();
    check_kinds();
    report_traffic("drain_deep");
  endtask

  // FLOW_RESET in the cycle after DRAINED first reads 1

  // Flow 2 -> 9 in class 1 sends 30 frames of 1 to 8 flits while sink 9 is ready one cycle in
  // four, beside frames of the other three classes from 2 to 9, so packets of the flow wait at
  // port 9 for earlier ones still in the mesh. Every frame is handed to admission before the
  // fence, then DRAINED of node 2 is read with FLOW_RESET queued behind each read, to start in
  // the cycle after the first read that gives 1. DRAINED covers the waiting packets, so the
  // reset must find none of the flow at port 9 and retire nothing (no EGRESS_DROP, no discard),
  // the next frame of the flow must land with sequence number 0, and nothing may be lost.
  task automatic test_reset_at_drained();
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned sent;
    int unsigned reads;
    logic [31:0] word;
    logic [31:0] taken;
    logic [APB_ADDR_W-1:0] addr;
    longint start;
    phk_tb_apb_request read;
    phk_tb_apb_request reset;
    phk_tb_frame frames[$];
    phk_tb_frame next;

    if (!$value$plusargs("src=%d", src)) src = 2;
    if (!$value$plusargs("dest=%d", dest)) dest = 9 % NODES;
    cls = 1;
    word = '0;
    word[5:0] = 6'(src);
    word[13:8] = 6'(dest);
    word[17:16] = 2'(cls);
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.sinks[dest].mode = SINK_RANDOM;
    env.sinks[dest].ready_pct = 0;
    env.sinks[dest].max_low = 3;
    env.model.drain_interval = env.sinks[dest].drain_interval();
    clear_all_counters();

    // the flow and the other classes of the pair
    for (int i = 0; i < 30; i++) begin
      frames.push_back(env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), KEEP_W));
      env.send(frames[$]);
      if (i % 3 == 2) begin
        frames.push_back(env.generators[src].make_directed(src, dest, (cls + 1 + $urandom_range(2)) % NUM_CLASSES,
                                                           $urandom_range(8, 1), KEEP_W));
        env.send(frames[$]);
      end
    end
    sent = frames.size();
    start = env.now;
    do begin
      read_counter(src, CNT_RX_PACKETS, taken);
      if (env.now - start > 20000) tb_fail($sformatf("node %0d handed %0d of %0d packets to admission", src, taken, sent));
    end while (taken != sent);

    // steps 2 to 4
    apb_write(DRAIN_FLOW_FENCE, word);
    env.model.fence(src, dest, cls, 1);
    addr = DRAIN_STATUS_BASE + APB_ADDR_W'(DRAIN_STATUS_STRIDE * src + 4 * (dest / 32));
    reads = 0;
    start = env.now;
    do begin
      read = new(0, addr);
      reset = new(1, LOST_FLOW_RESET, word);
      read.then_request = reset;
      read.then_bit = dest % 32;
      apb_access(read);
      reads++;
      if (read.slverr) tb_fail("DRAINED read answered with PSLVERR");
      if (env.now - start > 40000) tb_fail($sformatf("DRAINED bit %0d of node %0d still reads 0", dest, src));
    end while (!read.rdata[dest % 32]);
    while (!reset.done) @(posedge clk);
    if (reset.slverr || reset.t_start != read.t_end)
      tb_fail($sformatf("FLOW_RESET set up at %0d after the read that ended at %0d", reset.t_start, read.t_end));
    env.model.fence(src, dest, cls, 0);
    $display("DRAINED bit %0d of node %0d read 1 after %0d reads, FLOW_RESET set up in the next cycle", dest, src, reads);

    // step 5
    wait_cycles(16);
    clear_landed();
    next = env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), KEEP_W);
    env.send(next);
    env.send(env.generators[src].make_directed(src, dest, (cls + 1) % NUM_CLASSES, 4, KEEP_W));
    wait_traffic();
    drain(40000);
    foreach (frames[i]) if (!frames[i].delivered) tb_fail($sformatf("%s was not delivered", frames[i].describe()));
    if (!next.delivered) tb_fail($sformatf("%s after FLOW_RESET was not delivered", next.describe()));
    expect_numbers(src, dest, cls, 1, "after FLOW_RESET");
    report_traffic("reset_at_drained");
    check_counters();
    check_kinds();
  endtask
