  // common steps

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_reset_done();
    do @(posedge clk); while (env.in_reset || !env.rst_n_next);
  endtask

  task automatic apb_access(phk_tb_apb_request request);
    env.apb.pending.push_back(request);
    do @(posedge clk); while (!request.done);
    if (request.aborted) tb_fail($sformatf("APB access to 0x%04h cut by reset", request.addr));
  endtask

  function automatic int unsigned apb_waits(phk_tb_apb_request request);
    return int'(request.t_end - request.t_start) - 2;
  endfunction

  task automatic apb_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    phk_tb_apb_request request = new(1, addr, data, strb);
    apb_access(request);
    if (request.slverr) tb_fail($sformatf("write to 0x%04h answered with PSLVERR", addr));
    if (apb_waits(request) != 0)
      tb_fail($sformatf("write to 0x%04h took %0d wait states", addr, apb_waits(request)));
    if (strb != 4'hF) return;
    case (addr)
      REG_CTRL: env.model.xy_only = data[CTRL_XY_ONLY];
      REG_STALL_LIMIT: env.model.stall_limit = data[STALL_W-1:0];
      REG_C0_RATE: env.model.c0_rate = data[RATE_W-1:0];
      REG_C0_BURST: env.model.c0_burst = data[BURST_W-1:0];
      REG_FAIR: env.scoreboard.set_fair(data);
      REG_CLASS_WEIGHT: foreach (env.model.weight[c]) env.model.weight[c] = data[8*c+:8];
      REG_GAP_LIMIT: begin
        env.model.gap_limit = data[GAP_W-1:0];
        for (int p = 0; p < env.nodes; p++) env.generators[p].gap_limit = data[GAP_W-1:0];
      end
      default: ;
    endcase
  endtask

  task automatic apb_read(logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    phk_tb_apb_request request = new(0, addr);
    apb_access(request);
    if (request.slverr) tb_fail($sformatf("read of 0x%04h answered with PSLVERR", addr));
    data = request.rdata;
  endtask

  function automatic logic [APB_ADDR_W-1:0] counter_addr(int unsigned node, int unsigned index);
    return REG_COUNTER_BASE + APB_ADDR_W'(COUNTER_NODE_STRIDE * node + 4 * index);
  endfunction

  task automatic read_counter(int unsigned node, int unsigned index, output logic [31:0] value);
    phk_tb_apb_request request = new(0, counter_addr(node, index));
    apb_access(request);
    if (request.slverr) tb_fail($sformatf("counter %0d of node %0d answered with PSLVERR", index, node));
    if (apb_waits(request) > 16)
      tb_fail($sformatf("counter read took %0d wait states", apb_waits(request)));
    value = request.rdata;
  endtask

  task automatic expect_read(logic [APB_ADDR_W-1:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    apb_read(addr, value);
    if (value !== expected)
      tb_fail($sformatf("%s at 0x%04h reads %08h, expected %08h", what, addr, value, expected));
  endtask

  task automatic drain(longint limit = 200000);
    longint start;
    longint bound;
    longint settle;
    longint taken;
    longint entered;
    longint dropped;
    longint finished;
    logic [31:0] value;
    int unsigned listed;
    phk_tb_scoreboard board;
    phk_tb_model model;

    board = env.scoreboard;
    model = env.model;
    start = env.now;
    while (!env.quiet()) begin
      @(posedge clk);
      if (env.now - start > limit)
        tb_fail($sformatf("traffic did not drain within %0d cycles, %0d good frames pending", limit,
                          env.scoreboard.pending_good()));
    end
    wait_cycles(300);

    // free frames still listed
    settle = 0;
    listed = 0;
    foreach (board.flows[k]) begin
      foreach (board.flows[k][i]) begin
        bound = model.progress_bound(board.flows[k][i], model.outstanding_flits[board.flows[k][i].dest]);
        if (bound > settle) settle = bound;
        listed++;
      end
    end

    // A free frame can still be in the fabric when the good ones are out, and a port that has
    // left discard delivers it. Wait until each is seen at its port or the counters account
    // for every frame taken, for up to the progress bound and one stall counted from here.
    // Deliveries are read before admissions, so equal sums cannot hide a packet that entered
    // the mesh between the reads.
    start = env.now;
    while (listed != 0 && env.now - start <= settle + model.stall_limit) begin
      finished = 0;
      for (int n = 0; n < env.nodes; n++) begin
        read_counter(n, CNT_TX_PACKETS, value);
        finished += value;
        read_counter(n, CNT_TX_DISCARDS, value);
        finished += value;
      end
      taken = 0;
      entered = 0;
      dropped = 0;
      for (int n = 0; n < env.nodes; n++) begin
        read_counter(n, CNT_RX_PACKETS, value);
        entered += value;
        read_counter(n, CNT_RX_DROPS, value);
        dropped += value;
        taken += model.frames_taken[n];
      end
      if (entered + dropped == taken && entered == finished) break;
      listed = 0;
      foreach (board.flows[k]) listed += board.flows[k].size();
    end
    env.scoreboard.final_check();
  endtask

  task automatic set_port_enable(bit enable[MAX_NODES]);
    logic [63:0] bits;
    bits = '0;
    for (int p = 0; p < env.nodes; p++) bits[p] = enable[p];
    apb_write(REG_PORT_ENABLE_LO, bits[31:0]);
    if (NODES > 32) apb_write(REG_PORT_ENABLE_HI, bits[63:32]);
  endtask

  function automatic longint sent_packets(logic [31:0] value[NUM_COUNTERS]);
    return longint'(value[CNT_ORDERED_SENT]) + value[CNT_OPEN_SENT];
  endfunction

  // Admission counters of one node. Every packet handed to admission is sent in one of the two
  // modes or dropped for a fenced flow, and a packet waits at most once. A head asks at most
  // once while it waits and once more in the decision that sends it, when the send leaves less
  // free space than its cost, so requests are at most waits plus packets sent.
  function automatic void check_admission(int unsigned n, logic [31:0] value[NUM_COUNTERS], longint fenced);
    if (value[CNT_RX_PACKETS] != sent_packets(value) + fenced)
      tb_fail($sformatf("node %0d: RX_PACKETS %0d, %0d sent ordered, %0d open and %0d dropped for a fence", n,
                        value[CNT_RX_PACKETS], value[CNT_ORDERED_SENT], value[CNT_OPEN_SENT], fenced));
    if (value[CNT_ADMIT_WAITS] > value[CNT_RX_PACKETS])
      tb_fail($sformatf("node %0d: ADMIT_WAITS %0d above RX_PACKETS %0d", n, value[CNT_ADMIT_WAITS],
                        value[CNT_RX_PACKETS]));
    if (value[CNT_SPACE_REQUESTS] > longint'(value[CNT_ADMIT_WAITS]) + sent_packets(value))
      tb_fail($sformatf("node %0d: SPACE_REQUESTS %0d above ADMIT_WAITS %0d and %0d packets sent", n,
                        value[CNT_SPACE_REQUESTS], value[CNT_ADMIT_WAITS], sent_packets(value)));
  endfunction

  // counters against the model once the fabric has been idle for 64 cycles
  task automatic check_counters();
    logic [31:0] value[NUM_COUNTERS];
    longint rx_total;
    longint tx_total;
    longint discard_total;
    phk_tb_model model;
    model = env.model;
    rx_total = 0;
    tx_total = 0;
    discard_total = 0;
    wait_cycles(80);
    for (int n = 0; n < env.nodes; n++) begin
      for (int i = 0; i < NUM_COUNTERS; i++) read_counter(n, i, value[i]);
      rx_total += value[CNT_RX_PACKETS];
      tx_total += value[CNT_TX_PACKETS];
      discard_total += value[CNT_TX_DISCARDS];
      check_admission(n, value, model.fenced_drops[n]);
      if (value[CNT_RX_PACKETS] + value[CNT_RX_DROPS] != model.frames_taken[n])
        tb_fail($sformatf("node %0d: RX_PACKETS %0d + RX_DROPS %0d, %0d frames taken", n,
                          value[CNT_RX_PACKETS], value[CNT_RX_DROPS], model.frames_taken[n]));
      if (value[CNT_RX_DROPS] + value[CNT_RX_ERROR_TAILS] != model.drops_fixed[n] + model.body_faults[n]
          || value[CNT_RX_DROPS] < model.drops_fixed[n])
        tb_fail($sformatf("node %0d: RX_DROPS %0d RX_ERROR_TAILS %0d, expected %0d drops and %0d body errors",
                          n, value[CNT_RX_DROPS], value[CNT_RX_ERROR_TAILS], model.drops_fixed[n],
                          model.body_faults[n]));
      if (value[CNT_RX_FLITS] < model.good_flits_in[n]
          || value[CNT_RX_FLITS] > model.good_flits_in[n] + model.free_flits_in[n])
        tb_fail($sformatf("node %0d: RX_FLITS %0d outside %0d..%0d", n, value[CNT_RX_FLITS],
                          model.good_flits_in[n], model.good_flits_in[n] + model.free_flits_in[n]));
      if (value[CNT_ECC_CORRECTED] != model.ecc_single_at[n] || value[CNT_ECC_UNCORRECTED] != model.ecc_double_at[n]
          || value[CNT_HDR_REPAIRS] != model.hdr_repairs_at[n])
        tb_fail($sformatf("node %0d: ECC_CORRECTED %0d ECC_UNCORRECTED %0d HDR_REPAIRS %0d, injected %0d %0d %0d", n,
                          value[CNT_ECC_CORRECTED], value[CNT_ECC_UNCORRECTED], value[CNT_HDR_REPAIRS],
                          model.ecc_single_at[n], model.ecc_double_at[n], model.hdr_repairs_at[n]));
      if (value[CNT_TX_DISCARDS] > model.lost_to[n] + model.seen_error_frames[n])
        tb_fail($sformatf("node %0d: TX_DISCARDS %0d, at most %0d frames were lost or cut", n,
                          value[CNT_TX_DISCARDS], model.lost_to[n] + model.seen_error_frames[n]));
      if (!model.discard_seen) begin
        if (value[CNT_TX_PACKETS] != model.seen_frames[n] || value[CNT_TX_FLITS] != model.seen_beats[n]
            || value[CNT_TX_ERROR_PACKETS] != model.seen_error_frames[n])
          tb_fail($sformatf("node %0d: TX_PACKETS %0d TX_FLITS %0d TX_ERROR_PACKETS %0d, seen %0d frames %0d beats %0d error frames",
                            n, value[CNT_TX_PACKETS], value[CNT_TX_FLITS], value[CNT_TX_ERROR_PACKETS],
                            model.seen_frames[n], model.seen_beats[n], model.seen_error_frames[n]));
        if (value[CNT_STALL_EVENTS] != 0) tb_fail($sformatf("node %0d counted a stall", n));
      end
    end
    if (rx_total != tx_total + discard_total)
      tb_fail($sformatf("RX_PACKETS total %0d, TX_PACKETS %0d + TX_DISCARDS %0d", rx_total, tx_total,
                        discard_total));
    $display("counters: %0d packets in, %0d delivered, %0d discarded", rx_total, tx_total, discard_total);
  endtask

  task automatic check_kinds();
    logic [31:0] status;
    apb_read(REG_IRQ_STATUS, status);
    for (int k = 0; k < NUM_ERR_KINDS; k++) begin
      if (env.model.kind_must[k] && !status[k])
        tb_fail($sformatf("IRQ_STATUS %04h lacks kind %s", status[15:0], err_kind_e'(k)));
      if (status[k] && !env.model.kind_may[k])
        tb_fail($sformatf("IRQ_STATUS %04h has unexpected kind %s", status[15:0], err_kind_e'(k)));
    end
    if (status[31:NUM_ERR_KINDS] != 0) tb_fail("IRQ_STATUS reserved bits set");
  endtask

  task automatic clear_errors();
    apb_write(REG_IRQ_STATUS, 32'h0001_FFFF);
    apb_write(REG_ERR_LOG0, $urandom);
    env.model.clear_kinds();
  endtask

  function automatic logic [31:0] log_word(err_kind_e kind, int unsigned node, logic [15:0] detail);
    logic [31:0] word;
    word = '0;
    word[31] = 1;
    word[28:24] = kind;
    word[21:16] = node;
    word[15:0] = detail;
    return word;
  endfunction

  task automatic report_traffic(string label);
    phk_tb_scoreboard board;
    board = env.scoreboard;
    $display("%s: %0d frames in, %0d dropped at ingress, %0d delivered (%0d error-marked), %0d free frames not delivered",
             label, board.frames_in, board.frames_dropped_ingress, board.frames_delivered,
             board.frames_error_delivered, board.frames_free_lost);
    if (board.good_delivered > 0)
      $display("%s: good latency mean %0d max %0d cycles", label, board.latency_sum / board.good_delivered,
               board.latency_max);
  endtask

  // random traffic on every port, sinks within the drain interval of 3
  task automatic setup_random(int unsigned frames, int unsigned fault_permille = 0);
    int unsigned max_flits;
    if (!$value$plusargs("max_flits=%d", max_flits)) max_flits = MAX_FLITS;
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].max_flits = max_flits;
      env.generators[p].gap_limit = env.model.gap_limit;
      env.generators[p].gap_pct = 5;
      env.generators[p].max_gap = 2;
      env.generators[p].fault_permille = fault_permille;
      env.drivers[p].idle_pct = 20;
      env.drivers[p].max_idle = 8;
      env.sinks[p].mode = SINK_RANDOM;
      env.sinks[p].ready_pct = 50 + $urandom_range(50);
      env.sinks[p].max_low = 2;
      env.auto_frames[p] = frames;
    end
    env.model.drain_interval = 3;
  endtask

  task automatic wait_traffic(longint limit = 400000);
    longint start;
    start = env.now;
    while (!env.traffic_done()) begin
      @(posedge clk);
      if (env.now - start > limit) tb_fail("sources did not finish");
    end
  endtask

  // one frame from every source to every destination, to show no VC lost its credits
  task automatic link_probe(int unsigned classes);
    for (int s = 0; s < env.nodes; s++)
      for (int d = 0; d < env.nodes; d++)
        for (int k = 0; k < classes; k++)
          env.send(env.generators[s].make_directed(s, d, (s + d + k) % NUM_CLASSES, 2 * VC_DEPTH, KEEP_W));
    wait_traffic();
    drain();
  endtask

  // tests

  task automatic test_smoke();
    env.send(env.generators[0].make_directed(0, NODES - 1, 1, 3, 17));
    env.send(env.generators[NODES-1].make_directed(NODES - 1, 0, 2, 1, KEEP_W));
    drain(5000);
    report_traffic("smoke");
    if (env.scoreboard.good_delivered != 2) tb_fail("smoke frames not both delivered");
    check_counters();
    check_kinds();
  endtask

  task automatic test_random();
    int unsigned frames;
    if (!$value$plusargs("frames=%d", frames)) frames = 10;
    setup_random(frames);
    wait_traffic();
    drain();
    report_traffic("random");
    check_counters();
    check_kinds();
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    env.model.drain_interval = 1;
    link_probe(2);
    report_traffic("random and probe");
    check_counters();
  endtask

  task automatic test_malformed_random();
    int unsigned frames;
    if (!$value$plusargs("frames=%d", frames)) frames = 10;
    setup_random(frames, 10);
    wait_traffic();
    drain();
    report_traffic("malformed_random");
    check_counters();
    check_kinds();
  endtask

  task automatic test_hotspot();
    int unsigned frames;
    int hot;
    if (!$value$plusargs("frames=%d", frames)) frames = 12;
    hot = $urandom_range(NODES - 1);
    setup_random(frames);
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].max_flits = 39;
      env.generators[p].long_pct = 10;
      if (p != hot && $urandom_range(3) != 0) env.generators[p].hot_dest = hot;
    end
    env.sinks[hot].ready_pct = 90;
    $display("hot spot at port %0d", hot);
    wait_traffic();
    drain();
    report_traffic("hotspot");
    check_counters();
    check_kinds();
  endtask

  task automatic test_stream();
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned counts[2];
    int unsigned sizes[2];
    int unsigned min_rate;
    longint first;
    longint last;
    longint flits;
    longint held;
    real rate;
    logic [31:0] start_modes[4];
    logic [31:0] end_modes[4];
    phk_tb_frame frames[$];

    if (!$value$plusargs("min_rate=%d", min_rate)) min_rate = 90;
    src = $urandom_range(NODES - 1);
    do dest = $urandom_range(NODES - 1); while (dest == src);
    cls = $urandom_range(NUM_CLASSES - 1);
    sizes = '{2, 20};
    counts = '{400, 80};
    for (int phase = 0; phase < 2; phase++) begin
      env.monitors[dest].first_beat = -1;
      flits = env.monitors[dest].beats;
      read_modes(src, start_modes);
      held = env.model.ready_low[src];
      frames.delete();
      for (int i = 0; i < counts[phase]; i++) begin
        frames.push_back(env.generators[src].make_directed(src, dest, cls, sizes[phase], KEEP_W));
        env.send(frames[i]);
      end
      while (env.monitors[dest].beats - flits < counts[phase] * sizes[phase]) begin
        @(posedge clk);
        if (env.now - env.last_activity > 5000) tb_fail("stream stopped");
      end
      first = env.monitors[dest].first_beat;
      last = env.monitors[dest].last_activity;
      flits = env.monitors[dest].beats - flits;
      drain(20000);
      rate = real'(flits) / real'(last - first + 1);
      $display("stream %0d -> %0d class %0d, %0d-flit frames: %0d flits in %0d cycles, %.3f flit/cycle",
               src, dest, cls, sizes[phase], flits, last - first + 1, rate);
      read_modes(src, end_modes);
      $display("ingress of %0d: %0d flits in %0d cycles, TREADY low in %0d cycles, %0d open, %0d ordered, %0d requests, %0d waits",
               src, flits, frames[$].t_last_in - frames[0].t_first_in + 1, env.model.ready_low[src] - held,
               end_modes[0] - start_modes[0], end_modes[1] - start_modes[1], end_modes[2] - start_modes[2],
               end_modes[3] - start_modes[3]);
      if (rate * 100.0 < real'(min_rate))
        tb_fail($sformatf("stream of %0d-flit frames ran at %.3f flit/cycle, below %0d%%", sizes[phase],
                          rate, min_rate));
    end
    check_counters();
    check_kinds();
  endtask

  task automatic test_reset();
    phk_tb_frame frames[MAX_NODES];
    phk_tb_apb_request request;
    longint release_edge;
    longint reset_start;
    int unsigned reset_edges;

    apb_write(REG_GAP_LIMIT, 12);
    setup_random(1000);
    wait_cycles(1500 + $urandom_range(1500));

    // reset in mid-traffic, of one edge when asked
    for (int p = 0; p < env.nodes; p++) env.auto_frames[p] = 0;
    if (!$value$plusargs("reset_edges=%d", reset_edges)) reset_edges = 2 + $urandom_range(6);
    env.request_reset(reset_edges);
    do @(posedge clk); while (!env.in_reset);
    reset_start = env.now;
    for (int p = 0; p < env.nodes; p++) begin
      env.drivers[p].pending.delete();
      frames[p] = env.generators[p].make_directed(p, $urandom_range(NODES - 1),
                                                  $urandom_range(NUM_CLASSES - 1),
                                                  $urandom_range(40, 1), $urandom_range(KEEP_W, 1));
      env.send(frames[p]);
    end
    request = new(0, REG_GAP_LIMIT);
    env.apb.pending.push_back(request);

    // Accesses in the first cycle after reset, which ends at the release edge. The env fails
    // the test on any TREADY, TVALID, PREADY, PSLVERR or IRQ before that edge.
    do @(posedge clk); while (!request.done);
    release_edge = env.reset_release;
    if (env.reset_low_edges != reset_edges || env.reset_rise != reset_start + reset_edges ||
        release_edge != env.reset_rise + RESET_STAGES)
      tb_fail($sformatf("reset of %0d edges from cycle %0d rose at %0d after %0d edges and ended at %0d",
                        reset_edges, reset_start, env.reset_rise, env.reset_low_edges, release_edge));
    if (request.slverr || request.rdata != 32'(GAP_LIMIT_RESET))
      tb_fail($sformatf("GAP_LIMIT read after reset gave %08h error %0d", request.rdata, request.slverr));
    if (request.t_start != release_edge - 1 || apb_waits(request) != 0)
      tb_fail($sformatf("APB access after reset set up after cycle %0d with %0d wait states, expected %0d",
                        request.t_start, apb_waits(request), release_edge - 1));
    for (int p = 0; p < env.nodes; p++)
      if (frames[p].t_first_in != release_edge)
        tb_fail($sformatf("port %0d took its first beat after reset at cycle %0d, expected %0d", p,
                          frames[p].t_first_in, release_edge));
    drain(20000);
    check_counters();
    check_kinds();

    // traffic goes on after reset
    setup_random(3);
    wait_traffic();
    drain();
    report_traffic("after reset");
    check_counters();
  endtask

  task automatic test_apb();
    logic [31:0] masks[logic [APB_ADDR_W-1:0]];
    logic [31:0] resets[logic [APB_ADDR_W-1:0]];
    logic [31:0] shadow;
    logic [31:0] value;
    logic [31:0] data;
    logic [3:0] strb;
    logic [63:0] enables;
    logic [APB_ADDR_W-1:0] bad_addr[$];
    phk_tb_apb_request request;
    phk_tb_frame frame;
    int p;

    enables = '0;
    for (int n = 0; n < env.nodes; n++) enables[n] = 1;
    resets[REG_ID] = {ID_MAGIC, 8'(MESH_Y), 8'(MESH_X)};
    resets[REG_CTRL] = 0;
    resets[REG_PORT_ENABLE_LO] = enables[31:0];
    resets[REG_PORT_ENABLE_HI] = enables[63:32];
    resets[REG_CLASS_WEIGHT] = {4{WEIGHT_RESET}};
    resets[REG_C0_RATE] = 32'(C0_RATE_RESET);
    resets[REG_C0_BURST] = 32'(C0_BURST_RESET);
    resets[REG_STALL_LIMIT] = 32'(STALL_LIMIT_RESET);
    resets[REG_GAP_LIMIT] = 32'(GAP_LIMIT_RESET);
    resets[REG_VERSION] = 32'h0001_0000;
    resets[REG_FAIR] = 32'h0020_0028;
    resets[REG_IRQ_STATUS] = 0;
    resets[REG_IRQ_MASK] = 0;
    resets[REG_ERR_LOG0] = 0;
    resets[REG_ERR_LOG1] = 0;
    masks[REG_CTRL] = 32'h1;
    masks[REG_PORT_ENABLE_LO] = enables[31:0];
    masks[REG_PORT_ENABLE_HI] = enables[63:32];
    masks[REG_CLASS_WEIGHT] = 32'hFFFF_FFFF;
    masks[REG_C0_RATE] = 32'hFF;
    masks[REG_C0_BURST] = 32'hFFF;
    masks[REG_STALL_LIMIT] = 32'hF_FFFF;
    masks[REG_GAP_LIMIT] = 32'hFF;
    masks[REG_FAIR] = 32'h007F_0FFF;
    masks[REG_IRQ_MASK] = 32'h1_FFFF;

    // reset values without wait states
    foreach (resets[addr]) begin
      request = new(0, addr);
      apb_access(request);
      if (request.slverr || request.rdata !== resets[addr] || apb_waits(request) != 0)
        tb_fail($sformatf("reset read of 0x%04h gave %08h error %0d after %0d wait states, expected %08h",
                          addr, request.rdata, request.slverr, apb_waits(request), resets[addr]));
    end
    for (int n = 0; n < env.nodes; n += NODES - 1)
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        read_counter(n, i, value);
        if (value != 0) tb_fail($sformatf("counter %0d of node %0d is %0d after reset", i, n, value));
      end
    if (irq !== 0) tb_fail("irq high after reset");

    // read and write with strobes
    foreach (masks[addr]) begin
      shadow = resets[addr];
      for (int i = 0; i < 12; i++) begin
        data = i == 0 ? 32'hFFFF_FFFF : i == 1 ? 32'h0 : $urandom;
        strb = i < 4 ? 4'hF : 4'($urandom);
        request = new(1, addr, data, strb);
        apb_access(request);
        if (request.slverr || apb_waits(request) != 0 || request.rdata != 0)
          tb_fail($sformatf("write of 0x%04h: error %0d, %0d wait states, prdata %08h", addr,
                            request.slverr, apb_waits(request), request.rdata));
        for (int b = 0; b < 4; b++) if (strb[b]) shadow[8*b+:8] = data[8*b+:8];
        shadow &= masks[addr];
        expect_read(addr, shadow, "register");
      end
      apb_write(addr, resets[addr]);
      expect_read(addr, resets[addr], "restored register");
    end

    // writes to read-only registers
    bad_addr = '{REG_ID, REG_VERSION, REG_ERR_LOG1, counter_addr(0, 0), counter_addr(NODES - 1, NUM_COUNTERS - 1),
                 16'h2000, 16'h2000 + APB_ADDR_W'(8 * NODES - 4)};
    foreach (bad_addr[i]) begin
      request = new(1, bad_addr[i], $urandom);
      apb_access(request);
      if (!request.slverr || apb_waits(request) != 0)
        tb_fail($sformatf("write to read-only 0x%04h: error %0d after %0d wait states", bad_addr[i],
                          request.slverr, apb_waits(request)));
    end
    expect_read(REG_ID, resets[REG_ID], "ID after a write");
    expect_read(REG_VERSION, resets[REG_VERSION], "VERSION after a write");
    expect_read(REG_ERR_LOG1, 0, "ERR_LOG1 after a write");

    // unmapped and unaligned addresses
    bad_addr = '{16'h0044, 16'h0048, 16'h0FFC, 16'h0006, 16'h0011, 16'h1002,
                 REG_COUNTER_BASE + APB_ADDR_W'(COUNTER_NODE_STRIDE * NODES), 16'h2002,
                 16'h2000 + APB_ADDR_W'(8 * NODES), 16'hFFFC};
    foreach (bad_addr[i]) begin
      for (int write = 0; write < 2; write++) begin
        request = new(write[0], bad_addr[i], 32'hFFFF_FFFF);
        apb_access(request);
        if (!request.slverr || apb_waits(request) != 0 || request.rdata != 0)
          tb_fail($sformatf("%s of unmapped 0x%04h: error %0d, %0d wait states, prdata %08h",
                            write ? "write" : "read", bad_addr[i], request.slverr, apb_waits(request),
                            request.rdata));
      end
    end
    foreach (resets[addr]) expect_read(addr, resets[addr], "register after unmapped writes");

    // error log, status and interrupt
    p = $urandom_range(NODES - 1);
    frame = env.generators[p].make_directed(p, 0, 2, 2, 5, FAULT_DEST_RANGE);
    env.send(frame);
    drain(5000);
    expect_read(REG_ERR_LOG0, log_word(ERR_DEST_RANGE, p, 16'(frame.tuser[10:0])), "ERR_LOG0");
    expect_read(REG_ERR_LOG1, 1, "ERR_LOG1");
    expect_read(REG_IRQ_STATUS, 1 << ERR_DEST_RANGE, "IRQ_STATUS");
    wait_cycles(2);
    if (irq !== 0) tb_fail("irq high with IRQ_MASK zero");
    apb_write(REG_IRQ_MASK, 1 << ERR_CLASS_RANGE);
    wait_cycles(2);
    if (irq !== 0) tb_fail("irq high for a masked kind");
    apb_write(REG_IRQ_MASK, 1 << ERR_DEST_RANGE);
    wait_cycles(2);
    if (irq !== 1) tb_fail("irq low with its kind set and enabled");
    apb_write(REG_IRQ_STATUS, ~(32'(1) << ERR_DEST_RANGE));
    expect_read(REG_IRQ_STATUS, 1 << ERR_DEST_RANGE, "IRQ_STATUS after clearing other bits");
    wait_cycles(2);
    if (irq !== 1) tb_fail("irq dropped when other status bits were cleared");
    apb_write(REG_IRQ_STATUS, 1 << ERR_DEST_RANGE);
    expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after write one to clear");
    wait_cycles(2);
    if (irq !== 0) tb_fail("irq high after its status bit was cleared");
    expect_read(REG_ERR_LOG0, log_word(ERR_DEST_RANGE, p, 16'(frame.tuser[10:0])), "ERR_LOG0 after a status clear");
    apb_write(REG_ERR_LOG0, 0, 4'h0);
    expect_read(REG_ERR_LOG0, 0, "ERR_LOG0 after a write");
    expect_read(REG_ERR_LOG1, 0, "ERR_LOG1 after a write of ERR_LOG0");

    // only the first error is captured
    p = $urandom_range(NODES - 1);
    frame = env.generators[p].make_directed(p, 1, 0, 3, 9, FAULT_CLASS_RANGE);
    env.send(frame);
    drain(5000);
    env.send(env.generators[0].make_directed(0, 1, 0, 2, 7, FAULT_LEN_ZERO));
    drain(5000);
    wait_cycles(20);
    expect_read(REG_ERR_LOG0, log_word(ERR_CLASS_RANGE, p, 16'(frame.tuser[10:0])), "ERR_LOG0 after two errors");
    expect_read(REG_ERR_LOG1, 2, "ERR_LOG1 after two errors");
    apb_write(REG_IRQ_MASK, 0);
    clear_errors();
    expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing");

    // counters and their clear
    p = $urandom_range(NODES - 1);
    env.send(env.generators[p].make_directed(p, NODES - 1 - p, 3, 4, 32));
    drain(5000);
    check_counters();
    read_counter(p, CNT_RX_PACKETS, value);
    if (value != 1) tb_fail($sformatf("RX_PACKETS of node %0d is %0d after one frame", p, value));
    apb_write(REG_CTRL, 32'h2);
    expect_read(REG_CTRL, 0, "CTRL after clear_counters");
    env.model.clear_tallies();
    check_counters();
    read_counter(NODES - 1 - p, CNT_TX_FLITS, value);
    if (value != 0) tb_fail("TX_FLITS not cleared by clear_counters");
  endtask

  task automatic check_log(err_kind_e kind, int unsigned node, phk_tb_frame frame);
    logic [31:0] value;
    logic [15:0] detail;
    s_tuser_t tuser;
    // head faults log class and destination or the declared length, body faults the beat index
    tuser = frame.tuser;
    case (kind)
      ERR_LEN_RANGE: detail = 16'(tuser.length);
      ERR_SHORT_FRAME, ERR_LONG_FRAME, ERR_KEEP_HOLE, ERR_GAP: detail = 16'(frame.bad_beat);
      default: detail = 16'(tuser[10:0]);
    endcase
    wait_cycles(20);
    expect_read(REG_ERR_LOG0, log_word(kind, node, detail), $sformatf("ERR_LOG0 for %s", kind.name()));
    apb_read(REG_ERR_LOG1, value);
    if (value == 0) tb_fail("ERR_LOG1 zero after an error");
    check_kinds();
    clear_errors();
  endtask

  function automatic int unsigned far_node(int unsigned node);
    return (MESH_Y - 1 - node / MESH_X) * MESH_X + (MESH_X - 1 - node % MESH_X);
  endfunction

  task automatic test_malformed();
    fault_e faults[$];
    phk_tb_frame frame;
    bit enable[MAX_NODES];
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    err_kind_e kind;

    faults = env.generators[0].fault_list;
    for (int round = 0; round < 3; round++) begin
      foreach (faults[i]) begin
        src = $urandom_range(NODES - 1);
        dest = far_node(src);
        cls = $urandom_range(NUM_CLASSES - 1);
        env.sinks[dest].mode = round == 1 ? SINK_RANDOM : SINK_ALWAYS;
        env.sinks[dest].ready_pct = 50;
        env.model.drain_interval = 3;
        env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(40, 1), $urandom_range(KEEP_W, 1)));
        frame = env.generators[src].make_directed(src, dest, cls,
                                                  round == 2 ? $urandom_range(3, 1) : $urandom_range(288, 60),
                                                  $urandom_range(KEEP_W, 1), faults[i]);
        env.send(frame);
        env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(40, 1), $urandom_range(KEEP_W, 1)));
        drain(50000);
        kind = frame.outcome == OUTCOME_DROP ? frame.drop_kind : env.model.body_kind(frame.fault);
        $display("%s from %0d to %0d: %s, bad beat %0d", faults[i].name(), src, dest, frame.outcome.name(),
                 frame.bad_beat);
        check_log(kind, src, frame);
      end
    end

    // a gap of exactly the limit is legal
    apb_write(REG_GAP_LIMIT, 5);
    src = $urandom_range(NODES - 1);
    frame = env.generators[src].make_directed(src, far_node(src), 1, 6, 20);
    frame.gap_before[1] = 5;
    frame.gap_before[4] = 5;
    env.send(frame);
    drain(5000);
    expect_read(REG_ERR_LOG0, 0, "ERR_LOG0 after a legal gap");
    frame = env.generators[src].make_directed(src, far_node(src), 1, 6, 20);
    frame.fault = FAULT_GAP;
    frame.bad_beat = 3;
    frame.gap_before[3] = 6;
    env.send(frame);
    drain(5000);
    check_log(ERR_GAP, src, frame);
    apb_write(REG_GAP_LIMIT, GAP_LIMIT_RESET);

    // disabled destination and disabled source
    dest = $urandom_range(NODES - 1);
    do src = $urandom_range(NODES - 1); while (src == dest);
    foreach (enable[n]) enable[n] = n < NODES && n != dest;
    set_port_enable(enable);
    wait_cycles(10);
    env.model.port_enable[dest] = 0;
    frame = env.generators[src].make_directed(src, dest, 2, 3, 3);
    env.send(frame);
    drain(5000);
    check_log(ERR_DEST_DISABLED, src, frame);
    frame = env.generators[dest].make_directed(dest, src, 2, 3, 3);
    env.send(frame);
    drain(5000);
    check_log(ERR_PORT_DISABLED, dest, frame);
    frame = env.generators[dest].make_directed(dest, src, 1, 2, 3, FAULT_DEST_RANGE);
    env.send(frame);
    drain(5000);
    check_log(ERR_DEST_RANGE, dest, frame);
    foreach (enable[n]) enable[n] = n < env.nodes;
    set_port_enable(enable);
    wait_cycles(10);
    env.model.port_enable[dest] = 1;

    // flows touched by the drops still deliver
    env.send(env.generators[src].make_directed(src, dest, 2, 5, 32));
    env.send(env.generators[dest].make_directed(dest, src, 2, 5, 32));
    drain(5000);
    expect_read(REG_ERR_LOG0, 0, "ERR_LOG0 after good frames");
    report_traffic("malformed");
    check_counters();
  endtask

  // no new frame to or from the port until every one already presented has been taken
  task automatic quiesce_port(int unsigned port);
    bit busy;
    for (int p = 0; p < env.nodes; p++) begin
      phk_tb_frame kept[$];
      env.generators[p].allowed_dest[port] = 0;
      foreach (env.drivers[p].pending[i])
        if (env.drivers[p].pending[i].dest != port && p != int'(port)) kept.push_back(env.drivers[p].pending[i]);
      env.drivers[p].pending = kept;
    end
    env.drivers[port].hold = 1;
    do begin
      @(posedge clk);
      busy = env.drivers[port].current != null;
      for (int p = 0; p < env.nodes; p++)
        if (env.drivers[p].current != null && env.drivers[p].current.dest == port) busy = 1;
    end while (busy);
  endtask

  task automatic resume_port(int unsigned port);
    for (int p = 0; p < env.nodes; p++) env.generators[p].allowed_dest[port] = 1;
    env.drivers[port].hold = 0;
  endtask

  task automatic test_disable();
    bit enable[MAX_NODES];
    int unsigned port;

    port = $urandom_range(NODES - 1);
    setup_random(100000);
    for (int p = 0; p < env.nodes; p++) env.generators[p].max_flits = 64;
    wait_cycles(1500);

    // disable with packets in flight
    quiesce_port(port);
    env.scoreboard.release_port(port);
    env.model.discard_seen = 1;
    env.model.kind(ERR_PORT_DISABLED, 0);
    env.model.kind(ERR_ERROR_DELIVERY, 0);
    foreach (enable[n]) enable[n] = n < NODES && n != port;
    set_port_enable(enable);
    wait_cycles(10);
    env.model.port_enable[port] = 0;
    resume_port(port);
    $display("port %0d disabled at cycle %0d", port, env.now);
    wait_cycles(3000);

    // enable again, then everything to the port must arrive
    quiesce_port(port);
    foreach (enable[n]) enable[n] = n < env.nodes;
    set_port_enable(enable);
    wait_cycles(10);
    env.model.port_enable[port] = 1;
    resume_port(port);
    $display("port %0d enabled at cycle %0d", port, env.now);
    wait_cycles(3000);

    for (int p = 0; p < env.nodes; p++) env.auto_frames[p] = 0;
    wait_traffic();
    drain();
    report_traffic("disable");
    check_counters();
    check_kinds();
  endtask

  task automatic feed_dead_sources(int unsigned first, int unsigned second, int unsigned port, int unsigned cycles);
    int unsigned other;
    int unsigned step[2];
    int unsigned sources[2];
    sources = '{first, second};
    step = '{0, 0};
    repeat (cycles) begin
      @(posedge clk);
      for (int i = 0; i < 2; i++) begin
        if (env.drivers[sources[i]].pending.size() >= 2) continue;
        do other = $urandom_range(NODES - 1); while (other == port);
        case (step[i] % 3)
          0: env.send(env.generators[sources[i]].make_directed(sources[i], port, 1, MAX_FLITS, KEEP_W));
          1: env.send(env.generators[sources[i]].make_directed(sources[i], other, 1, 20, KEEP_W));
          default:
            env.send(env.generators[sources[i]].make_directed(sources[i], i == 0 ? port : other, 2, 20, KEEP_W));
        endcase
        step[i]++;
      end
    end
  endtask

  task automatic test_dead_sink();
    int unsigned port;
    int unsigned first;
    int unsigned second;
    int unsigned limit;
    longint live_before;
    longint live_now;
    longint start;

    limit = 1200;
    apb_write(REG_STALL_LIMIT, limit);
    port = $urandom_range(NODES - 1);
    do first = $urandom_range(NODES - 1); while (first == port);
    do second = $urandom_range(NODES - 1); while (second == port || second == first);
    setup_random(100000);
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].max_flits = 64;
      env.generators[p].allowed_dest[port] = 0;
      env.generators[p].gap_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.auto_frames[first] = 0;
    env.auto_frames[second] = 0;
    env.model.drain_interval = 1;
    env.source_bound = 3 * limit + 3000;
    env.model.discard_seen = 1;
    env.model.kind(ERR_STALL, 1);
    env.model.kind(ERR_ERROR_DELIVERY, 0);
    // packets retired by the discard raise EGRESS_DROP
    env.model.kind(ERR_EGRESS_DROP, 0);
    feed_dead_sources(first, second, port, 1500);

    // stop the sink inside a frame
    start = env.now;
    while (!(m_axis_tvalid[port] && env.monitors[port].current != null)) begin
      feed_dead_sources(first, second, port, 1);
      if (env.now - start > 20000) tb_fail("no frame started at the dead port");
    end
    env.start_dead(port);
    env.scoreboard.release_port(port);
    env.scoreboard.free_dest[port] = 1;
    $display("sink %0d stopped at cycle %0d, sources %0d and %0d", port, env.now, first, second);

    // traffic between the other ports goes on
    for (int interval = 0; interval < 8; interval++) begin
      live_before = 0;
      for (int p = 0; p < env.nodes; p++) if (p != int'(port)) live_before += env.monitors[p].beats;
      feed_dead_sources(first, second, port, limit / 2);
      live_now = 0;
      for (int p = 0; p < env.nodes; p++) if (p != int'(port)) live_now += env.monitors[p].beats;
      $display("dead sink interval %0d: %0d beats delivered at other ports", interval, live_now - live_before);
      if (live_now == live_before) tb_fail("traffic between other ports stopped");
    end

    // the sink drains again
    env.sinks[port].mode = SINK_ALWAYS;
    start = env.now;
    while (!env.scoreboard.dead_rule_seen) begin
      feed_dead_sources(first, second, port, 1);
      if (env.now - start > 5000) tb_fail("the held frame never ended after TREADY returned");
    end
    feed_dead_sources(first, second, port, 200);
    env.scoreboard.free_dest[port] = 0;
    env.scoreboard.draining[port] = 1;
    env.dead_port = -1;
    feed_dead_sources(first, second, port, 3000);

    for (int p = 0; p < env.nodes; p++) env.auto_frames[p] = 0;
    wait_traffic();
    drain();
    report_traffic("dead_sink");
    check_counters();
    check_kinds();
    read_counter_check_stall(port);
  endtask

  task automatic read_counter_check_stall(int unsigned port);
    logic [31:0] value;
    read_counter(port, CNT_STALL_EVENTS, value);
    if (value == 0) tb_fail($sformatf("no stall event counted at port %0d", port));
    $display("port %0d counted %0d stall events", port, value);
  endtask

  task automatic test_latency();
    int unsigned sources[$];
    int unsigned count[int];
    int unsigned low[int];
    int unsigned high[int];
    int unsigned failures;
    int unsigned hops;
    longint latency;
    longint start;
    longint worst;
    phk_tb_frame frame;

    if (NODES <= 16) for (int s = 0; s < env.nodes; s++) sources.push_back(s);
    else sources = '{0, NODES - 1, MESH_X - 1, $urandom_range(NODES - 1)};
    failures = 0;
    worst = -1000;
    foreach (sources[i]) begin
      for (int d = 0; d < env.nodes; d++) begin
        frame = env.generators[sources[i]].make_directed(sources[i], d, (sources[i] + d) % NUM_CLASSES,
                                                         $urandom_range(4, 1), $urandom_range(KEEP_W, 1));
        env.send(frame);
        start = env.now;
        while (!frame.resolved || frame.t_first_out < 0) begin
          @(posedge clk);
          if (env.now - start > 2000) tb_fail($sformatf("%s not delivered at zero load", frame.describe()));
        end
        wait_cycles(4);
        hops = frame.hops;
        latency = frame.t_first_out - frame.t_first_in;
        if (!count.exists(hops)) begin
          count[hops] = 0;
          low[hops] = latency;
          high[hops] = latency;
        end
        count[hops]++;
        if (latency < low[hops]) low[hops] = latency;
        if (latency > high[hops]) high[hops] = latency;
        if (latency - longint'(3 * hops) > worst) worst = latency - longint'(3 * hops);
        if (latency > 3 * hops + 8) begin
          failures++;
          $display("latency %0d -> %0d: %0d cycles over %0d hops, limit %0d", sources[i], d, latency, hops,
                   3 * hops + 8);
        end
      end
    end
    $display("hops  frames  min  max  limit");
    foreach (count[h]) $display("%4d  %6d  %3d  %3d  %5d", h, count[h], low[h], high[h], 3 * h + 8);
    drain(5000);
    check_counters();
    $display("zero-load head latency, %0dx%0d: at most 3H + %0d over %0d frames, specification at most 3H + 8: %s",
             MESH_X, MESH_Y, worst, sources.size() * env.nodes, failures == 0 ? "pass" : "fail");
    if (failures > 0) tb_fail($sformatf("%0d frames above the zero-load latency limit", failures));
  endtask

  task automatic run_saturation(bit xy, bit mixed, int unsigned warmup, int unsigned window,
                                output real accepted, output real low, output real high);
    longint base[MAX_NODES];
    longint delta[MAX_NODES];
    longint total;
    real mean;

    apb_write(REG_CTRL, 32'(xy));
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].fast = 1;
      env.generators[p].exclude_self = 1;
      env.generators[p].max_flits = 39;
      env.generators[p].full_beats = 1;
      env.generators[p].fixed_class = mixed ? -1 : 1;
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
      env.auto_frames[p] = 64'd1 << 40;
    end
    env.model.drain_interval = 1;
    wait_cycles(warmup);
    for (int s = 0; s < env.nodes; s++) begin
      base[s] = 0;
      for (int p = 0; p < env.nodes; p++) base[s] += env.monitors[p].flits_from[s];
    end
    wait_cycles(window);
    total = 0;
    for (int s = 0; s < env.nodes; s++) begin
      delta[s] = -base[s];
      for (int p = 0; p < env.nodes; p++) delta[s] += env.monitors[p].flits_from[s];
      total += delta[s];
    end
    for (int p = 0; p < env.nodes; p++) env.auto_frames[p] = 0;
    wait_traffic();
    drain();

    mean = real'(total) / NODES;
    accepted = mean / window;
    low = 1.0e9;
    high = 0.0;
    for (int s = 0; s < env.nodes; s++) begin
      if (real'(delta[s]) / mean < low) low = real'(delta[s]) / mean;
      if (real'(delta[s]) / mean > high) high = real'(delta[s]) / mean;
    end
  endtask

  task automatic test_saturation();
    int unsigned warmup;
    int unsigned window;
    int unsigned phases;
    real accepted[3];
    real low[3];
    real high[3];
    string names[3];

    if (!$value$plusargs("warmup=%d", warmup)) warmup = 2000;
    if (!$value$plusargs("window=%d", window)) window = 4000;
    if (!$value$plusargs("phases=%d", phases)) phases = 7;
    names = '{"class 1, adaptive", "class 1, xy_only", "four classes, adaptive"};
    for (int phase = 0; phase < 3; phase++) begin
      if (!phases[phase]) continue;
      run_saturation(phase == 1, phase == 2, warmup, window, accepted[phase], low[phase], high[phase]);
      $display("saturation %s: %.3f flit/cycle/node, per-source min %.3f max %.3f of the mean",
               names[phase], accepted[phase], low[phase], high[phase]);
    end
    $display("run                      accepted  min/mean  max/mean");
    for (int phase = 0; phase < 3; phase++)
      if (phases[phase])
        $display("%-24s %8.3f  %8.3f  %8.3f", names[phase], accepted[phase], low[phase], high[phase]);
    check_counters();
    if (phases[0]) begin
      if (accepted[0] < 0.40) tb_fail($sformatf("saturation throughput %.3f below 0.40", accepted[0]));
      if (low[0] < 0.85 || high[0] > 1.15)
        tb_fail($sformatf("per-source throughput %.3f..%.3f of the mean, outside 15%%", low[0], high[0]));
    end
  endtask
