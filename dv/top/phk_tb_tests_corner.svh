  // layout of a flit in a router buffer, from the least significant field up
  localparam int unsigned PAYLOAD_LSB = 0;
  localparam int unsigned BIRTH_LSB = PAYLOAD_LSB + PAYLOAD_CODE_W;
  localparam int unsigned HDR_B_LSB = BIRTH_LSB + EPOCH_W;
  localparam int unsigned HDR_A_LSB = HDR_B_LSB + HEADER_CODE_W;
  localparam int unsigned CTRL_B_LSB = HDR_A_LSB + HEADER_CODE_W;
  localparam int unsigned CTRL_A_LSB = CTRL_B_LSB + CTRL_CODE_W;

  // dest, src and class sit at the top of the header data bits
  localparam int unsigned FLOW_FIELD_W = 2 * NODE_W + CLASS_W;
  localparam int unsigned FLOW_FIELD_LSB = HEADER_W - FLOW_FIELD_W;

  bit corner_trickling;
  bit corner_polling;
  int unsigned corner_trickle_period;
  int unsigned corner_overruns;
  int unsigned corner_longest;

  initial begin
    corner_trickling = 0;
    corner_polling = 0;
    corner_trickle_period = 1;
    corner_overruns = 0;
    corner_longest = 0;
  end

  // common steps

  function automatic int unsigned node_at(int unsigned x, int unsigned y);
    return y * MESH_X + x;
  endfunction

  function automatic void xy_path(int unsigned src, int unsigned dest, output int unsigned path[$]);
    int unsigned x;
    int unsigned y;
    x = src % MESH_X;
    y = src / MESH_X;
    path.delete();
    path.push_back(src);
    while (x != dest % MESH_X) begin
      x = x < dest % MESH_X ? x + 1 : x - 1;
      path.push_back(node_at(x, y));
    end
    while (y != dest / MESH_X) begin
      y = y < dest / MESH_X ? y + 1 : y - 1;
      path.push_back(node_at(x, y));
    end
  endfunction

  task automatic clear_all_counters();
    apb_write(REG_CTRL, 32'(1) << CTRL_CLEAR_COUNTERS);
    env.model.clear_tallies();
  endtask

  task automatic restore_config();
    apb_write(REG_CLASS_WEIGHT, {4{WEIGHT_RESET}});
    apb_write(REG_C0_RATE, 32'(C0_RATE_RESET));
    apb_write(REG_C0_BURST, 32'(C0_BURST_RESET));
    apb_write(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET));
    apb_write(REG_GAP_LIMIT, 32'(GAP_LIMIT_RESET));
  endtask

  function automatic longint beats_elsewhere(int unsigned port);
    longint total;
    total = 0;
    for (int p = 0; p < NODES; p++) if (p != int'(port)) total += env.monitors[p].beats;
    return total;
  endfunction

  // no frame in this test may be an error delivery, only closing beats and drops
  function automatic void forbid_error_delivery();
    env.model.kind_may[ERR_ERROR_DELIVERY] = 0;
    env.model.kind_must[ERR_ERROR_DELIVERY] = 0;
  endfunction

  // a port in discard counts closing beats apart from delivered data
  task automatic check_discard_port(int unsigned port, bit stalls, output logic [31:0] discards);
    logic [31:0] value[NUM_COUNTERS];
    phk_tb_model model;
    model = env.model;
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(port, i, value[i]);
    discards = value[CNT_TX_DISCARDS];
    $display("port %0d: TX_PACKETS %0d TX_FLITS %0d TX_DISCARDS %0d STALL_EVENTS %0d, seen %0d frames %0d beats, %0d closing, %0d lost",
             port, value[CNT_TX_PACKETS], value[CNT_TX_FLITS], value[CNT_TX_DISCARDS],
             value[CNT_STALL_EVENTS], model.seen_frames[port], model.seen_beats[port],
             model.seen_error_frames[port], model.lost_to[port]);
    if (value[CNT_TX_PACKETS] != model.seen_frames[port] - model.seen_error_frames[port])
      tb_fail($sformatf("port %0d: TX_PACKETS %0d, %0d frames delivered whole", port,
                        value[CNT_TX_PACKETS], model.seen_frames[port] - model.seen_error_frames[port]));
    if (value[CNT_TX_FLITS] != model.seen_beats[port] - model.seen_error_frames[port])
      tb_fail($sformatf("port %0d: TX_FLITS %0d, %0d data beats seen", port, value[CNT_TX_FLITS],
                        model.seen_beats[port] - model.seen_error_frames[port]));
    if (value[CNT_TX_DISCARDS] != model.lost_to[port] + model.seen_error_frames[port])
      tb_fail($sformatf("port %0d: TX_DISCARDS %0d, %0d retired and %0d cut", port,
                        value[CNT_TX_DISCARDS], model.lost_to[port], model.seen_error_frames[port]));
    if (value[CNT_TX_ERROR_PACKETS] != 0)
      tb_fail($sformatf("port %0d: TX_ERROR_PACKETS %0d without an error delivery", port,
                        value[CNT_TX_ERROR_PACKETS]));
    if (stalls && value[CNT_STALL_EVENTS] == 0) tb_fail($sformatf("port %0d counted no stall event", port));
    if (!stalls && value[CNT_STALL_EVENTS] != 0)
      tb_fail($sformatf("port %0d counted %0d stall events", port, value[CNT_STALL_EVENTS]));
  endtask

  // truncated wormhole

  task automatic measure_stream(int unsigned src, int unsigned dest, int unsigned cls, output real rate);
    int unsigned frames;
    int unsigned flits;
    longint earlier;
    longint start;
    frames = 24;
    flits = 20;
    earlier = env.monitors[dest].beats;
    env.monitors[dest].first_beat = -1;
    for (int i = 0; i < frames; i++)
      env.send(env.generators[src].make_directed(src, dest, cls, flits, KEEP_W));
    start = env.now;
    while (env.monitors[dest].beats - earlier < frames * flits) begin
      @(posedge clk);
      if (env.now - start > 20000) tb_fail("stream did not finish");
    end
    rate = real'(frames * flits)
         / real'(env.monitors[dest].last_activity - env.monitors[dest].first_beat + 1);
    drain(20000);
  endtask

  // every ordered pair of path nodes, every class, at once
  task automatic path_traffic(int unsigned path[$]);
    foreach (path[a])
      foreach (path[b])
        if (a != b)
          for (int c = 0; c < NUM_CLASSES; c++)
            env.send(env.generators[path[a]].make_directed(path[a], path[b], c, 2 * VC_DEPTH, KEEP_W));
    wait_traffic();
    drain();
  endtask

  task automatic test_truncated_wormhole();
    int unsigned src;
    int unsigned dest;
    int unsigned hops;
    int unsigned cut;
    int unsigned cls;
    int unsigned path[$];
    real base[NUM_CLASSES];
    real rate;
    logic [31:0] value;
    phk_tb_frame frame;
    m_tuser_t user;
    longint start;
    string names[3];

    src = 0;
    dest = NODES - 1;
    xy_path(src, dest, path);
    hops = env.model.hops(src, dest);
    cut = 3 * hops + 8 + 16;
    names = '{"early TLAST", "idle gap", "early TLAST behind a stopped sink"};

    for (int c = 1; c < NUM_CLASSES; c++) begin
      measure_stream(src, dest, c, base[c]);
      $display("class %0d stream %0d -> %0d before truncation: %.3f flit/cycle", c, src, dest, base[c]);
    end

    for (int phase = 0; phase < 3; phase++) begin
      cls = phase + 1;
      clear_all_counters();
      clear_errors();
      frame = env.generators[src].make_directed(src, dest, cls, cut + 40, KEEP_W);
      if (phase == 1) begin
        frame.fault = FAULT_GAP;
        frame.gap_before[cut] = env.model.gap_limit + 6;
      end else begin
        frame.fault = FAULT_SHORT;
        frame.beats = cut + 1;
        while (frame.data.size() > frame.beats) begin
          void'(frame.data.pop_back());
          void'(frame.keep.pop_back());
          void'(frame.gap_before.pop_back());
        end
        frame.keep[cut] = '1;
      end
      frame.bad_beat = cut;
      if (phase == 2) begin
        env.sinks[dest].mode = SINK_DEAD;
        env.scoreboard.draining[dest] = 0;
      end
      env.send(frame);
      env.send(env.generators[src].make_directed(src, dest, cls, 20, KEEP_W));

      // the head must be past the last router when the frame breaks
      start = env.now;
      while (frame.t_last_in < 0 && !(env.drivers[src].current == frame && env.drivers[src].beat >= cut)) begin
        @(posedge clk);
        if (env.now - start > 5000) tb_fail("truncated frame was not sent");
      end
      if (phase < 2) begin
        if (env.monitors[dest].current == null || env.monitors[dest].current.src() != src)
          tb_fail($sformatf("%s: output of frame %0d had not started at port %0d after %0d beats", names[phase],
                            frame.id, dest, cut));
      end else begin
        user = m_axis_tuser[dest];
        if (!m_axis_tvalid[dest] || user.src != src)
          tb_fail($sformatf("%s: head of frame %0d not presented at port %0d after %0d beats", names[phase],
                            frame.id, dest, cut));
        wait_cycles(200);
        env.sinks[dest].mode = SINK_ALWAYS;
        env.scoreboard.resume(dest, env.now);
      end
      wait_traffic();
      drain(50000);

      if (!frame.resolved) tb_fail($sformatf("%s: truncated frame never resolved", names[phase]));
      if (phase < 2 && !(frame.delivered && env.scoreboard.was_marked(frame)))
        tb_fail($sformatf("%s: frame %0d had started at the egress but was not delivered error-marked",
                          names[phase], frame.id));
      read_counter(src, CNT_RX_ERROR_TAILS, value);
      if (value != 1) tb_fail($sformatf("%s: RX_ERROR_TAILS of node %0d is %0d, expected 1", names[phase], src, value));
      read_counter(src, CNT_RX_DROPS, value);
      if (value != 0) tb_fail($sformatf("%s: RX_DROPS of node %0d is %0d, expected 0", names[phase], src, value));
      $display("%s, class %0d: frame cut at beat %0d of %0d over %0d hops, %s", names[phase], cls, cut,
               frame.flits, hops, frame.delivered ? "delivered error-marked" : "retired at the egress");
      check_log(phase == 1 ? ERR_GAP : ERR_SHORT_FRAME, src, frame);

      // the path must carry the same flow and every other flow as before
      measure_stream(src, dest, cls, rate);
      $display("class %0d stream after %s: %.3f flit/cycle, %.3f before", cls, names[phase], rate, base[cls]);
      if (rate < 0.9 * base[cls])
        tb_fail($sformatf("class %0d stream fell from %.3f to %.3f flit/cycle after %s", cls, base[cls], rate,
                          names[phase]));
      path_traffic(path);
      report_traffic("truncated_wormhole");
      check_counters();
      check_kinds();
    end
  endtask

  // class 0 hot spot

  // beats per class offered, refused and taken at the ingresses and delivered at the hot port
  bit class_watch;
  bit class_window;
  int unsigned class_hot;
  longint class_offered[NUM_CLASSES];
  longint class_refused[NUM_CLASSES];
  longint class_taken[NUM_CLASSES];
  longint class_delivered[NUM_CLASSES];
  longint class_least_queued[NUM_CLASSES];
  longint class_dry[NUM_CLASSES];
  int unsigned ingress_class[MAX_NODES];
  bit ingress_open[MAX_NODES];

  initial begin
    class_watch = 0;
    class_window = 0;
    class_hot = 0;
    foreach (class_offered[c]) begin
      class_offered[c] = 0;
      class_refused[c] = 0;
      class_taken[c] = 0;
      class_delivered[c] = 0;
    end
    foreach (ingress_open[p]) ingress_open[p] = 0;
  end

  // The ingress TUSER is valid on the first beat only, so the class is held until TLAST.
  always @(posedge clk) begin
    s_tuser_t in_user;
    m_tuser_t out_user;
    int unsigned cls;
    longint queued;
    if (!rst_n) begin
      foreach (ingress_open[p]) ingress_open[p] = 0;
    end else if (class_watch) begin
      for (int p = 0; p < NODES; p++) begin
        if (!s_axis_tvalid[p]) continue;
        in_user = s_axis_tuser[p];
        cls = ingress_open[p] ? ingress_class[p] : int'(in_user.cls);
        if (cls >= NUM_CLASSES) continue;
        class_offered[cls]++;
        if (!s_axis_tready[p]) begin
          class_refused[cls]++;
          continue;
        end
        class_taken[cls]++;
        ingress_class[p] = cls;
        ingress_open[p] = !s_axis_tlast[p];
      end

      out_user = m_axis_tuser[class_hot];
      if (m_axis_tvalid[class_hot] && m_axis_tready[class_hot]) class_delivered[out_user.cls[CLASS_W-1:0]]++;

      // flits taken at the ingress and not yet delivered at the hot port
      if (class_window)
        for (int c = 0; c < NUM_CLASSES; c++) begin
          queued = class_taken[c] - class_delivered[c];
          if (queued < class_least_queued[c]) class_least_queued[c] = queued;
          if (queued == 0) class_dry[c]++;
        end
    end
  end

  // A source sends one class only. The frames of one source share its ingress, so a source that
  // mixed the classes would have them delivered in the proportion it offered them, whatever the
  // arbiter did. Class 0 comes from every other node in a checkerboard, the low classes take
  // turns over the rest.
  function automatic int unsigned source_class(int unsigned node);
    int unsigned rank;
    if ((node % MESH_X + node / MESH_X) % 2 == 0) return 0;
    rank = 0;
    for (int unsigned n = 0; n < node; n++) if ((n % MESH_X + n / MESH_X) % 2 == 1) rank++;
    return 1 + rank % (NUM_CLASSES - 1);
  endfunction

  task automatic read_admission(output logic [31:0] value[MAX_NODES][NUM_COUNTERS]);
    for (int n = 0; n < NODES; n++)
      for (int i = 0; i < NUM_COUNTERS; i++)
        if (i == CNT_RX_FLITS || i == CNT_TX_FLITS || i >= CNT_ADMIT_WAITS) read_counter(n, i, value[n][i]);
        else value[n][i] = '0;
  endtask

  // admission per group of sources over the whole phase, from the fabric counters
  task automatic report_admission(int unsigned hot, bit mixed, logic [31:0] at_start[MAX_NODES][NUM_COUNTERS]);
    logic [31:0] after[MAX_NODES][NUM_COUNTERS];
    longint sum[NUM_CLASSES][NUM_COUNTERS];
    int unsigned sources[NUM_CLASSES];
    int unsigned group;
    string label;

    read_admission(after);
    foreach (sum[c, i]) sum[c][i] = 0;
    foreach (sources[c]) sources[c] = 0;
    for (int n = 0; n < NODES; n++) begin
      if (n == int'(hot)) continue;
      group = mixed ? 0 : source_class(n);
      sources[group]++;
      for (int i = 0; i < NUM_COUNTERS; i++) sum[group][i] += longint'(after[n][i] - at_start[n][i]);
    end
    $display("sources  class  RX_FLITS  ADMIT_WAITS  OPEN_SENT  ORDERED_SENT  SPACE_REQUESTS");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (sources[c] == 0) continue;
      label = mixed ? "all" : $sformatf("%0d", c);
      $display("%7d  %5s  %8d  %11d  %9d  %12d  %14d", sources[c], label,
               sum[c][CNT_RX_FLITS], sum[c][CNT_ADMIT_WAITS], sum[c][CNT_OPEN_SENT], sum[c][CNT_ORDERED_SENT],
               sum[c][CNT_SPACE_REQUESTS]);
    end
    $display("TX_FLITS at port %0d: %0d", hot, after[hot][CNT_TX_FLITS] - at_start[hot][CNT_TX_FLITS]);
  endtask

  // The window is counted in flits sent at the hot port, long enough that the allowance of the
  // class floors, W + 2L with L the longest frame sent, is at most 1% of it.
  task automatic run_class_shares(int unsigned hot, bit mixed, int unsigned weights[NUM_CLASSES],
                                  int unsigned rate, int unsigned burst, int unsigned warmup,
                                  int unsigned longest);
    logic [31:0] counters[MAX_NODES][NUM_COUNTERS];
    longint base[NUM_CLASSES];
    longint flits[NUM_CLASSES];
    longint offered[NUM_CLASSES];
    longint refused[NUM_CLASSES];
    longint total;
    longint target;
    longint start;
    longint cycles;
    int unsigned weight_sum;
    int unsigned allowance;
    real remainder;
    real floor_flits;
    real first_tier;
    real class0_limit;
    string sources;

    weight_sum = 0;
    foreach (weights[c]) weight_sum += weights[c];
    allowance = weight_sum + 2 * longest;
    target = 100 * allowance;
    remainder = 1.0 - real'(rate) / 256.0;

    apb_write(REG_CLASS_WEIGHT, {8'(weights[3]), 8'(weights[2]), 8'(weights[1]), 8'(weights[0])});
    apb_write(REG_C0_RATE, rate);
    apb_write(REG_C0_BURST, burst);
    read_admission(counters);
    class_hot = hot;
    class_watch = 1;
    for (int p = 0; p < NODES; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].fast = 1;
      env.generators[p].hot_dest = hot;
      env.generators[p].min_flits = 1;
      env.generators[p].max_flits = longest;
      env.generators[p].full_beats = 1;
      if (!mixed) env.generators[p].fixed_class = source_class(p);
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
      env.auto_frames[p] = p == int'(hot) ? 0 : 64'd1 << 40;
    end
    env.model.drain_interval = 1;
    wait_cycles(warmup);

    // window
    foreach (base[c]) begin
      base[c] = class_delivered[c];
      offered[c] = class_offered[c];
      refused[c] = class_refused[c];
      class_least_queued[c] = class_taken[c] - class_delivered[c];
      class_dry[c] = 0;
    end
    start = env.now;
    class_window = 1;
    do begin
      @(posedge clk);
      total = 0;
      foreach (base[c]) total += class_delivered[c] - base[c];
    end while (total < target && real'(env.now - start) < real'(target) / 0.9);
    class_window = 0;
    cycles = env.now - start;
    foreach (flits[c]) begin
      flits[c] = class_delivered[c] - base[c];
      offered[c] = class_offered[c] - offered[c];
      refused[c] = class_refused[c] - refused[c];
    end
    for (int p = 0; p < NODES; p++) env.auto_frames[p] = 0;

    if (mixed) sources = "every source sends every class";
    else sources = "one class per source";
    $display("port %0d, %s, C0_RATE %0d C0_BURST %0d weights %0d %0d %0d %0d, frames 1 to %0d flits", hot, sources,
             rate, burst, weights[0], weights[1], weights[2], weights[3], longest);
    $display("window of %0d flits in %0d cycles (%.3f per cycle), allowance W + 2L = %0d flits (%.2f%%)", total,
             cycles, real'(total) / cycles, allowance, 100.0 * allowance / total);
    first_tier = real'(rate) / 256.0 * total + burst + longest;
    class0_limit = first_tier + (real'(total) - first_tier) * weights[0] / weight_sum;
    $display("class  flits  share    bound in flits  refused  least queued  dry cycles");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      floor_flits = remainder * weights[c] / weight_sum * total - allowance;
      $display("%5d  %5d  %5.4f  %8s %7.1f  %6.1f%%  %12d  %10d", c, flits[c], real'(flits[c]) / total,
               c == 0 ? "at most" : "at least", c == 0 ? class0_limit : floor_flits,
               offered[c] == 0 ? 0.0 : 100.0 * refused[c] / offered[c], class_least_queued[c], class_dry[c]);
    end
    if (total < target)
      tb_fail($sformatf("hot port %0d carried only %0d flits in %0d cycles, so the classes did not all request",
                        hot, total, cycles));
    for (int c = 0; c < NUM_CLASSES; c++)
      if (class_dry[c] != 0)
        tb_fail($sformatf("class %0d had no flit queued for port %0d in %0d cycles of the window, so the shares do not count",
                          c, hot, class_dry[c]));

    for (int c = 1; c < NUM_CLASSES; c++) begin
      floor_flits = remainder * weights[c] / weight_sum * total - allowance;
      if (real'(flits[c]) < floor_flits)
        tb_fail($sformatf("class %0d received %0d of %0d flits, %.1f under its floor of %.1f", c, flits[c], total,
                          floor_flits - flits[c], floor_flits));
    end
    if (real'(flits[0]) > class0_limit)
      tb_fail($sformatf("class 0 received %0d of %0d flits, above its profile and share (%.1f)", flits[0], total,
                        class0_limit));
    wait_traffic();
    drain();
    class_watch = 0;
    report_admission(hot, mixed, counters);
  endtask

  task automatic test_hotspot_class0();
    int unsigned hot;
    int unsigned warmup;
    int unsigned longest;
    int unsigned weights[NUM_CLASSES];
    bit mixed;

    if (!$value$plusargs("warmup=%d", warmup)) warmup = 3000;
    if (!$value$plusargs("longest=%d", longest)) longest = 39;
    mixed = $test$plusargs("mixed_sources");
    hot = $urandom_range(NODES - 1);
    weights = '{WEIGHT_RESET, WEIGHT_RESET, WEIGHT_RESET, WEIGHT_RESET};
    run_class_shares(hot, mixed, weights, C0_RATE_RESET, C0_BURST_RESET, warmup, longest);
    weights = '{2, 8, 4, 2};
    run_class_shares(hot, mixed, weights, 96, 32, warmup, longest);
    restore_config();
    report_traffic("hotspot_class0");
    check_counters();
    check_kinds();
  endtask

  // double-bit errors in a buffered head

  function automatic string buffer_path(int unsigned node, int unsigned port);
    return $sformatf("gen_node[%0d].u_node.u_router.gen_input[%0d].u_input.u_buffer", node, port);
  endfunction

  function automatic logic [FLOW_FIELD_W-1:0] flow_field(int unsigned src, int unsigned dest, int unsigned cls);
    return {NODE_W'(dest), NODE_W'(src), CLASS_W'(cls)};
  endfunction

  function automatic logic [15:0] ecc_detail(int unsigned place, int unsigned vc);
    return 16'({3'(place), 3'(vc)});
  endfunction

  // a few frames between the other nodes while the fault is in flight
  task automatic background(int unsigned skip);
    int unsigned dest;
    for (int p = 0; p < NODES; p++) begin
      if (p == int'(skip)) continue;
      do dest = $urandom_range(NODES - 1); while (dest == skip);
      env.send(env.generators[p].make_directed(p, dest, $urandom_range(NUM_CLASSES - 1), $urandom_range(24, 1),
                                               $urandom_range(KEEP_W, 1)));
    end
  endtask

  task automatic test_double_bit_head();
    string names[4];
    int unsigned flips[4][2];
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned next;
    int slot;
    logic [31:0] value;
    logic [31:0] expected;
    phk_tb_frame frame;

    if (CTRL_A_LSB + CTRL_CODE_W != STORED_FLIT_W)
      tb_fail("buffer word offsets do not add up to the stored flit width");
    names = '{"header copy a", "header copy b", "control copy a", "head payload"};
    flips[0] = '{HDR_A_LSB + 1, HDR_A_LSB + 20};
    flips[1] = '{HDR_B_LSB + 3, HDR_B_LSB + 30};
    flips[2] = '{CTRL_A_LSB + 0, CTRL_A_LSB + 5};
    flips[3] = '{PAYLOAD_LSB + 7, PAYLOAD_LSB + 200};
    cls = 1;

    for (int phase = 0; phase < 4; phase++) begin
      clear_all_counters();
      clear_errors();
      if (phase < 3) begin
        src = node_at(1, 1);
        dest = node_at(MESH_X - 1, MESH_Y - 1);
      end else begin
        src = node_at(0, 1);
        dest = node_at(MESH_X - 1, 1);
      end
      next = node_at(1, 1);

      // the head of the flow's next packet, in the local input buffer of its source router
      phk_fault_pkg::phk_fault_clear();
      slot = phk_fault_pkg::phk_fault_add(buffer_path(src, PORT_LOCAL), HDR_A_LSB + FLOW_FIELD_LSB, FLOW_FIELD_W,
                                          longint'(flow_field(src, dest, cls)), flips[phase][0], flips[phase][1]);
      if (slot < 0) tb_fail("fault table full");
      frame = env.generators[src].make_directed(src, dest, cls, 12, 20);
      if (phase == 3) begin
        env.model.expect_poison(frame);
        env.model.ecc_double_at[next] = 1;
        env.model.kind(ERR_ECC_DOUBLE, 1);
        env.model.kind(ERR_ERROR_DELIVERY, 1);
      end else begin
        env.model.hdr_repairs_at[src] = 1;
        env.model.kind(ERR_HDR_COPY, 1);
      end
      env.send(frame);
      env.send(env.generators[src].make_directed(src, dest, cls, 5, 9));
      background(src);
      wait_traffic();
      drain(20000);

      if (!phk_fault_pkg::phk_fault_was_applied(slot))
        tb_fail($sformatf("%s: no head of flow %0d -> %0d class %0d was written into %s", names[phase], src, dest,
                          cls, buffer_path(src, PORT_LOCAL)));
      if (phase == 3) begin
        if (!(frame.delivered && env.scoreboard.was_marked(frame)))
          tb_fail($sformatf("%s: poisoned frame %0d was not delivered error-marked", names[phase], frame.id));
      end else if (!frame.delivered || env.scoreboard.was_marked(frame)) begin
        tb_fail($sformatf("%s: frame %0d was not delivered whole", names[phase], frame.id));
      end

      // first error captured, and one report per event
      wait_cycles(20);
      apb_read(REG_ERR_LOG0, value);
      if (phase < 3) begin
        expected = log_word(ERR_HDR_COPY, src, ecc_detail(PORT_LOCAL, adaptive_vc(CLASS_W'(cls))));
        if (value !== expected)
          tb_fail($sformatf("%s: ERR_LOG0 reads %08h, expected %08h", names[phase], value, expected));
        expect_read(REG_ERR_LOG1, 1, $sformatf("ERR_LOG1 after a repaired %s", names[phase]));
      end else begin
        expected = log_word(ERR_ECC_DOUBLE, next, ecc_detail(PORT_WEST, 0));
        if (value[31:3] !== expected[31:3] || value[2:0] >> 1 != cls)
          tb_fail($sformatf("%s: ERR_LOG0 reads %08h, expected %08h with VC %0d or %0d", names[phase], value,
                            expected, adaptive_vc(CLASS_W'(cls)), escape_vc(CLASS_W'(cls))));
        expect_read(REG_ERR_LOG1, 2, "ERR_LOG1 after a poisoned head");
      end
      $display("%s: bits %0d and %0d flipped at node %0d, ERR_LOG0 %08h, frame %s", names[phase], flips[phase][0],
               flips[phase][1], src, value, frame.delivered ? "delivered" : "lost");
      report_traffic("double_bit_head");
      check_counters();
      check_kinds();
    end
    phk_fault_pkg::phk_fault_clear();
  endtask

  // reorder store full while the missing packet is on the escape network

  // Two other sources take the whole pool at a stopped sink with packets in its store: one
  // 288-flit packet (lease 60) and one of 104 flits (26 pages, lease 14, and its request ahead
  // for 26 is never granted, or granted and recalled for the first). The other sources then
  // fill their shares with a 1-flit and a 40-flit packet, each asking ahead for 12 behind a
  // pool that has no page left, so the store holds every page but the 2 of the own port. The
  // late source still holds its own share there: its 1-flit packet and a 40-flit packet must
  // both be sent, the second ordered behind the first, and taken by the full store. The
  // second asks ahead, and the packet after them does not fit and waits, 1 open, 1 ordered,
  // 1 request and 1 wait until the sink runs again.
  task automatic test_store_full_escape();
    int unsigned dest;
    int unsigned late;
    int unsigned share_flits;
    int unsigned stop;
    longint restart;
    logic [31:0] held[4];
    logic [31:0] later[4];
    logic [31:0] start_modes[4];
    phk_tb_frame first;
    phk_tb_frame missing;
    phk_tb_frame taker;
    phk_tb_frame after[$];

    dest = NODES - 1;
    late = 0;
    share_flits = PAGE_FLITS * share_pages(NODES);
    stop = 3000;
    apb_write(REG_STALL_LIMIT, 16384);
    clear_all_counters();
    env.model.drain_interval = 1;
    for (int p = 0; p < NODES; p++) env.sinks[p].mode = SINK_ALWAYS;
    read_modes(late, start_modes);

    // the pool taken by two sources, then every other share
    env.sinks[dest].mode = SINK_DEAD;
    env.scoreboard.draining[dest] = 0;
    taker = env.generators[1].make_directed(1, dest, 3, MAX_FLITS, KEEP_W);
    env.send(taker);
    wait_accepted(taker, "the 288-flit packet");
    while (taker.t_last_in < 0) @(posedge clk);
    taker = env.generators[2].make_directed(2, dest, 3, 104, KEEP_W);
    env.send(taker);
    wait_accepted(taker, "the 104-flit packet");
    while (taker.t_last_in < 0) @(posedge clk);
    for (int p = 3; p < NODES; p++)
      if (p != int'(dest)) begin
        env.send(env.generators[p].make_directed(p, dest, 2, 1, KEEP_W));
        env.send(env.generators[p].make_directed(p, dest, 2, share_flits - 2 * PAGE_FLITS, KEEP_W));
      end
    wait_cycles(1500);

    // the late flow
    first = env.generators[late].make_directed(late, dest, 1, 1, KEEP_W);
    env.send(first);
    missing = env.generators[late].make_directed(late, dest, 1, share_flits - 2 * PAGE_FLITS, KEEP_W);
    env.send(missing);
    for (int i = 0; i < 3; i++) begin
      after.push_back(env.generators[late].make_directed(late, dest, 1, 20, KEEP_W));
      env.send(after[i]);
    end
    wait_cycles(stop - 1500);
    if (env.monitors[dest].beats != 0) tb_fail("the stopped sink took beats");
    read_modes(late, held);
    $display("node %0d with the sink of %0d stopped: %0d open, %0d ordered, %0d requests, %0d waits", late, dest,
             held[0] - start_modes[0], held[1] - start_modes[1], held[2] - start_modes[2], held[3] - start_modes[3]);
    if (held[0] - start_modes[0] != 1 || held[1] - start_modes[1] != 1 || held[2] - start_modes[2] != 1 || held[3] - start_modes[3] != 1)
      tb_fail($sformatf("node %0d sent %0d open and %0d ordered with %0d requests and %0d waits into its share at the full store, expected one of each",
                        late, held[0] - start_modes[0], held[1] - start_modes[1], held[2] - start_modes[2], held[3] - start_modes[3]));
    if (after[0].t_first_out >= 0 || missing.t_first_out >= 0) tb_fail("a packet left the stopped sink");

    // restart with more traffic queued behind the full store
    env.sinks[dest].mode = SINK_ALWAYS;
    restart = env.now;
    env.scoreboard.resume(dest, restart);
    for (int p = 0; p < NODES; p++)
      if (p != int'(dest) && p != int'(late))
        env.send(env.generators[p].make_directed(p, dest, 3, 20, KEEP_W));
    wait_traffic();
    drain(100000);
    if (!missing.delivered) tb_fail("the ordered packet was not delivered");
    $display("ordered packet from %0d (%0d flits, %0d hops) delivered %0d cycles after the sink restarted",
             late, missing.flits, missing.hops, missing.t_first_out - restart);
    read_modes(late, later);
    $display("node %0d in all: %0d open, %0d ordered, %0d requests, %0d waits", late, later[0] - start_modes[0],
             later[1] - start_modes[1], later[2] - start_modes[2], later[3] - start_modes[3]);
    report_traffic("store_full_escape");
    check_counters();
    check_kinds();
    apb_write(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET));
  endtask

  // destination disabled with packets in flight

  task automatic test_disable_in_flight();
    bit enable[MAX_NODES];
    int unsigned port;
    phk_tb_frame inflight[$];
    phk_tb_frame frame;
    int unsigned flow;
    int unsigned flow_key;
    int unsigned good;
    int unsigned cut;
    int unsigned lost;
    int first_bad;
    int last_bad;
    logic [31:0] discards;
    longint earlier;

    port = $urandom_range(NODES - 1);
    setup_random(100000);
    for (int p = 0; p < NODES; p++) begin
      env.generators[p].max_flits = 64;
      if (p != int'(port) && p % 3 != 0) env.generators[p].hot_dest = port;
    end
    env.sinks[port].ready_pct = 70;
    wait_cycles(2000);

    // in-flight packets become free, new ones to the port are dropped at the ingress
    for (int p = 0; p < NODES; p++) env.generators[p].hot_dest = -1;
    quiesce_port(port);
    for (int s = 0; s < NODES; s++)
      for (int c = 0; c < NUM_CLASSES; c++) begin
        flow_key = env.scoreboard.key(s, port, c);
        for (int i = 0; i < env.scoreboard.flows[flow_key].size(); i++)
          inflight.push_back(env.scoreboard.flows[flow_key][i]);
      end
    env.scoreboard.release_port(port);
    env.scoreboard.closing_ports[port] = 1;
    env.model.discard_seen = 1;
    env.model.kind(ERR_PORT_DISABLED, 0);
    // a packet promoted in the cycle the port leaves discard may be retired at the enabled port
    env.model.kind(ERR_EGRESS_DROP, 0);
    foreach (enable[n]) enable[n] = n < NODES && n != port;
    set_port_enable(enable);
    wait_cycles(10);
    env.model.port_enable[port] = 0;
    resume_port(port);
    $display("port %0d disabled at cycle %0d with %0d packets in flight to it", port, env.now, inflight.size());
    for (int interval = 0; interval < 6; interval++) begin
      earlier = beats_elsewhere(port);
      wait_cycles(500);
      if (beats_elsewhere(port) == earlier) tb_fail("traffic between other ports stopped while the port was disabled");
    end

    quiesce_port(port);
    foreach (enable[n]) enable[n] = n < NODES;
    set_port_enable(enable);
    wait_cycles(10);
    env.model.port_enable[port] = 1;
    for (int p = 0; p < NODES; p++) if (p != int'(port) && p % 3 != 0) env.generators[p].hot_dest = port;
    resume_port(port);
    $display("port %0d enabled at cycle %0d", port, env.now);
    wait_cycles(3000);
    for (int p = 0; p < NODES; p++) env.auto_frames[p] = 0;
    wait_traffic();
    drain();

    // per flow, the packets not delivered whole form one run
    good = 0;
    cut = 0;
    lost = 0;
    for (int s = 0; s < NODES; s++)
      for (int c = 0; c < NUM_CLASSES; c++) begin
        first_bad = -1;
        last_bad = -1;
        flow = 0;
        foreach (inflight[i]) begin
          frame = inflight[i];
          if (frame.src != s || frame.cls != c) continue;
          if (!frame.resolved) tb_fail($sformatf("%s was never resolved", frame.describe()));
          if (frame.delivered && !env.scoreboard.was_marked(frame)) begin
            good++;
          end else begin
            if (frame.delivered) cut++;
            else lost++;
            if (first_bad < 0) first_bad = flow;
            last_bad = flow;
          end
          flow++;
        end
        flow = 0;
        foreach (inflight[i]) begin
          frame = inflight[i];
          if (frame.src != s || frame.cls != c) continue;
          if (int'(flow) > first_bad && int'(flow) < last_bad && frame.delivered
              && !env.scoreboard.was_marked(frame))
            tb_fail($sformatf("flow %0d -> %0d class %0d: %s delivered between packets retired in one discard",
                              s, port, c, frame.describe()));
          flow++;
        end
      end
    $display("in flight at the disable: %0d delivered whole, %0d cut with a closing beat, %0d retired", good, cut,
             lost);
    report_traffic("disable_in_flight");
    check_counters();
    check_discard_port(port, 0, discards);
    if (discards != 0) env.model.kind(ERR_PORT_DISABLED, 1);
    forbid_error_delivery();
    check_kinds();
  endtask

  // trickling sink

  // A run of cycles with TVALID high and TREADY low that reaches the limit is counted as an
  // overrun. A trickle inside the limit must never make one.
  task automatic trickle(int unsigned port, int unsigned limit);
    int unsigned count;
    int unsigned held;
    count = 0;
    held = 0;
    while (corner_trickling) begin
      @(posedge clk);
      if (m_axis_tvalid[port] && !m_axis_tready[port]) held++;
      else held = 0;
      if (held == limit) corner_overruns++;
      if (held > corner_longest) corner_longest = held;
      if (held >= limit && corner_trickle_period < limit)
        tb_fail($sformatf("the trickling sink held TREADY low for %0d cycles", held));
      count++;
      env.sinks[port].mode = count % corner_trickle_period == 0 ? SINK_ALWAYS : SINK_DEAD;
    end
    env.sinks[port].mode = SINK_ALWAYS;
  endtask

  task automatic poll_stalls(int unsigned port);
    logic [31:0] value;
    while (corner_polling) begin
      wait_cycles(256);
      read_counter(port, CNT_STALL_EVENTS, value);
      env.model.stall_events = value;
    end
  endtask

  task automatic feed_trickle(int unsigned feeders[$], int unsigned port, int unsigned cycles);
    int unsigned other;
    repeat (cycles) begin
      @(posedge clk);
      foreach (feeders[i]) begin
        if (env.drivers[feeders[i]].pending.size() >= 2) continue;
        do other = $urandom_range(NODES - 1); while (other == port);
        if ($urandom_range(1))
          env.send(env.generators[feeders[i]].make_directed(feeders[i], port, 1 + $urandom_range(1),
                                                            $urandom_range(64, 8), KEEP_W));
        else
          env.send(env.generators[feeders[i]].make_directed(feeders[i], other, $urandom_range(3), 20, KEEP_W));
      end
    end
  endtask

  // traffic between the other ports must keep moving
  task automatic trickle_intervals(int unsigned feeders[$], int unsigned port, int unsigned limit, int unsigned count,
                                   string phase);
    longint earlier;
    longint delivered;
    for (int interval = 0; interval < count; interval++) begin
      earlier = beats_elsewhere(port);
      delivered = env.monitors[port].beats;
      feed_trickle(feeders, port, 2 * limit);
      $display("%s, interval %0d: %0d beats at other ports, %0d at the trickling port, %0d overruns, %0d stall events",
               phase, interval, beats_elsewhere(port) - earlier, env.monitors[port].beats - delivered,
               corner_overruns, env.model.stall_events);
      if (beats_elsewhere(port) == earlier) tb_fail("traffic between other ports stopped");
    end
  endtask

  // The sink first takes a beat once every limit - 16 cycles, which the stall rule must never
  // punish, and then once every limit + 16 cycles, so that a beat presented just after a
  // transfer is held past the limit and the port must enter discard.
  task automatic test_trickle_sink();
    int unsigned port;
    int unsigned limit;
    int unsigned feeders[$];
    int unsigned pick;
    logic [31:0] discards;
    logic [31:0] early[NUM_COUNTERS];
    logic [31:0] stalls;

    limit = 600;
    apb_write(REG_STALL_LIMIT, limit);
    clear_all_counters();
    port = $urandom_range(NODES - 1);
    while (feeders.size() < 3) begin
      pick = $urandom_range(NODES - 1);
      if (pick == port) continue;
      foreach (feeders[i]) if (feeders[i] == pick) pick = port;
      if (pick != port) feeders.push_back(pick);
    end
    setup_random(100000);
    for (int p = 0; p < NODES; p++) begin
      env.generators[p].max_flits = 64;
      env.generators[p].allowed_dest[port] = 0;
      env.generators[p].gap_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    foreach (feeders[i]) env.auto_frames[feeders[i]] = 0;
    env.auto_frames[port] = 0;
    env.model.drain_interval = 1;
    env.model.discard_seen = 1;
    env.model.kind(ERR_STALL, 1);
    env.model.kind(ERR_EGRESS_DROP, 0);
    env.scoreboard.release_port(port);
    env.scoreboard.free_dest[port] = 1;
    env.scoreboard.draining[port] = 0;
    env.scoreboard.closing_ports[port] = 1;

    // just inside the limit
    corner_overruns = 0;
    corner_longest = 0;
    corner_trickle_period = limit - 16;
    corner_trickling = 1;
    corner_polling = 1;
    fork
      trickle(port, limit);
      poll_stalls(port);
    join_none
    $display("port %0d trickles one beat every %0d cycles, stall limit %0d, fed by %0d %0d %0d", port,
             corner_trickle_period, limit, feeders[0], feeders[1], feeders[2]);
    trickle_intervals(feeders, port, limit, 3, "inside");
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(port, i, early[i]);
    $display("port %0d inside the limit: longest run %0d cycles, TX_DISCARDS %0d STALL_EVENTS %0d", port,
             corner_longest, early[CNT_TX_DISCARDS], early[CNT_STALL_EVENTS]);
    if (early[CNT_STALL_EVENTS] != 0 || early[CNT_TX_DISCARDS] != 0)
      tb_fail($sformatf("port %0d counted %0d stall events and %0d discards while its sink took a beat every %0d cycles, inside the stall limit of %0d",
                        port, early[CNT_STALL_EVENTS], early[CNT_TX_DISCARDS], corner_trickle_period, limit));
    if (corner_longest + 32 < limit)
      tb_fail($sformatf("port %0d held a beat for at most %0d cycles while it trickled, so the limit was not approached",
                        port, corner_longest));

    // just outside the limit
    corner_trickle_period = limit + 16;
    $display("port %0d trickles one beat every %0d cycles", port, corner_trickle_period);
    trickle_intervals(feeders, port, limit, 6, "outside");
    read_counter(port, CNT_STALL_EVENTS, stalls);
    if (corner_overruns == 0)
      tb_fail($sformatf("port %0d never held a beat for %0d cycles, so the stall rule was not exercised", port,
                        limit));
    if (stalls == 0 || stalls > corner_overruns)
      tb_fail($sformatf("port %0d counted %0d stall events after %0d runs of %0d cycles with TVALID high and TREADY low",
                        port, stalls, corner_overruns, limit));

    // the port drains again, then takes new traffic in order
    corner_trickling = 0;
    corner_polling = 0;
    for (int p = 0; p < NODES; p++) env.auto_frames[p] = 0;
    wait_traffic();
    drain();
    wait_cycles(300);
    env.scoreboard.free_dest[port] = 0;
    env.scoreboard.draining[port] = 1;
    for (int p = 0; p < NODES; p++)
      if (p != int'(port))
        for (int c = 0; c < NUM_CLASSES; c++)
          env.send(env.generators[p].make_directed(p, port, c, $urandom_range(30, 1), $urandom_range(KEEP_W, 1)));
    wait_traffic();
    drain();
    report_traffic("trickle_sink");
    check_counters();
    check_discard_port(port, 1, discards);
    if (discards == 0) tb_fail($sformatf("port %0d retired no packet in discard", port));
    forbid_error_delivery();
    check_kinds();
    apb_write(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET));
  endtask

  // one source acknowledged by two destinations at once

  task automatic test_two_ackers();
    int unsigned frames;
    int unsigned x;
    int unsigned y;
    int unsigned first;
    int unsigned second;
    int unsigned cls;
    logic [31:0] value;
    longint modes[3];

    if (!$value$plusargs("frames=%d", frames)) frames = 40;
    for (int distance = 1; distance <= 2; distance++) begin
      for (int p = 0; p < NODES; p++) begin
        env.drivers[p].idle_pct = 30;
        env.drivers[p].max_idle = 12;
        env.sinks[p].mode = SINK_RANDOM;
        env.sinks[p].ready_pct = 80;
        env.sinks[p].max_low = 2;
      end
      env.model.drain_interval = 3;

      // the two destinations sit the same number of hops away in x and in y
      for (int p = 0; p < NODES; p++) begin
        x = p % MESH_X;
        y = p / MESH_X;
        first = node_at(x ^ distance, y);
        second = node_at(x, y ^ distance);
        cls = distance == 1 ? 2 : p % NUM_CLASSES;
        for (int i = 0; i < frames; i++)
          env.send(env.generators[p].make_directed(p, i % 2 == 0 ? first : second, cls, $urandom_range(4, 1),
                                                   $urandom_range(KEEP_W, 1)));
      end
      wait_traffic();
      drain();
    end

    modes = '{0, 0, 0};
    for (int p = 0; p < NODES; p++)
      for (int i = 0; i < 3; i++) begin
        read_counter(p, CNT_SPACE_REQUESTS + i, value);
        modes[i] += value;
      end
    $display("two_ackers: %0d packets sent open, %0d ordered, %0d space requests", modes[2], modes[1], modes[0]);
    expect_read(REG_ERR_LOG0, 0, "ERR_LOG0 after two-acknowledger traffic");
    report_traffic("two_ackers");
    check_counters();
    check_kinds();
  endtask
