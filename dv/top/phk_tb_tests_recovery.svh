  // flow reset without the fence, and a reset of one edge

  localparam int unsigned UNFENCED_RESETS = 4;
  localparam int unsigned UNFENCED_AFTER = 4000;

  int unsigned unfenced_src;
  bit unfenced_watch = 0;
  longint unfenced_stall_from = -1;
  longint unfenced_stall_longest = 0;

  // The acknowledgement of a packet leaves its destination before the packet is delivered.
  // A waiting head is sent once it arrives, so the wait may outlast the bound of the packets
  // ahead by the hop term and the constant of the progress bound.
  function automatic longint unfenced_allowance();
    return 8 * longint'(MESH_X + MESH_Y - 2) + 256;
  endfunction

  // Heads of the source seen on its admission link, and the cycle each frame of the source was
  // delivered. No frame of the source is dropped at admission in this test, so the first
  // unfenced_heads frames accepted are those whose heads have been sent.
  int unsigned unfenced_heads = 0;
  longint unfenced_resolved[int unsigned];

  // A waiting head is sent once its source's earlier packets to its destination x are
  // acknowledged, when no grant could cover it, or once the grant of its request arrives. A
  // chosen request at x waits only for the packets that held pages at x at its choice, so once
  // no packet to x from any source has been in the fabric for a while, every chosen request
  // there is granted within 2 * NODES + 4M + 8 cycles of its choice. No request is made there
  // meanwhile, because requests come with heads to x, so at most NODES - 1 others are chosen
  // before the head's own. M is allowed 128 queued acknowledgements at two cycles each and
  // four cycles a hop.
  function automatic longint unfenced_grant_allowance();
    longint message;
    message = 2 * longint'(DESCRIPTORS + NODES) + 4 * longint'(MESH_X + MESH_Y - 2);
    return longint'(NODES) * (2 * NODES + 4 * message + 8);
  endfunction

  // last cycle by which a frame is known to have left the fabric, or its bound
  function automatic longint unfenced_done_by(phk_tb_frame frame);
    if (!frame.resolved) return env.scoreboard.bound_limit(frame);
    if (frame.src == unfenced_src && unfenced_resolved.exists(frame.id)) return unfenced_resolved[frame.id];
    if (frame.delivered) return frame.t_first_out + longint'(env.model.drain_interval) * frame.flits;
    return env.scoreboard.bound_limit(frame);
  endfunction

  // The wait may therefore last until the latest of the source's own earlier packets is
  // delivered, or its bound if it is not, plus the allowance, or until the grant allowance has
  // passed since the last packet to the head's destination left the fabric, whichever is later.
  function automatic void unfenced_check_stall();
    longint limit;
    longint done_by;
    int unsigned dest;
    phk_tb_frame holder;
    phk_tb_frame waiting;
    string given;
    limit = unfenced_stall_from + unfenced_allowance();
    holder = null;
    waiting = null;
    if (unfenced_heads < load_made[unfenced_src].size() && load_made[unfenced_src][unfenced_heads].t_first_in >= 0)
      waiting = load_made[unfenced_src][unfenced_heads];
    foreach (load_made[unfenced_src][i]) begin
      phk_tb_frame frame = load_made[unfenced_src][i];
      if (i >= int'(unfenced_heads) || frame.t_first_in < 0 || frame.t_first_in > unfenced_stall_from) break;
      done_by = unfenced_done_by(frame);
      if (done_by + unfenced_allowance() > limit) begin
        limit = done_by + unfenced_allowance();
        holder = frame;
      end
    end
    if (waiting != null) begin
      dest = waiting.dest;
      for (int p = 0; p < env.nodes; p++)
        foreach (load_made[p][i]) begin
          phk_tb_frame frame = load_made[p][i];
          if (frame.dest != dest || frame.t_first_in < 0 || frame == waiting) continue;
          if (p == int'(unfenced_src) && i > int'(unfenced_heads)) continue;
          done_by = unfenced_done_by(frame);
          if (done_by + unfenced_grant_allowance() > limit) begin
            limit = done_by + unfenced_grant_allowance();
            holder = frame;
          end
        end
    end
    if (env.now <= limit) return;
    if (holder == null) given = "no packet sent before the wait";
    else if (holder.resolved) given = {"the delivery of ", holder.describe()};
    else given = {"the bound of ", holder.describe()};
    tb_fail($sformatf("port %0d held s_axis_tready low from cycle %0d to %0d with a beat presented and %0d heads sent, past cycle %0d given by %s",
                      unfenced_src, unfenced_stall_from, env.now, unfenced_heads, limit, given));
  endfunction

  always @(posedge clk) begin
    int node;
    int send_time;
    int vc;
    int birth;
    int src;
    int dest;
    int cls;
    int seq;
    int len;
    int mode;
    if (unfenced_watch && !env.in_reset) begin
      while (phk_admit_head_next(node, send_time, vc, birth, src, dest, cls, seq, len, mode) != 0)
        if (node == int'(unfenced_src)) unfenced_heads++;
      foreach (load_made[unfenced_src][i])
        if (load_made[unfenced_src][i].resolved && !unfenced_resolved.exists(load_made[unfenced_src][i].id))
          unfenced_resolved[load_made[unfenced_src][i].id] = env.now;
      if (s_axis_tvalid[unfenced_src] && !s_axis_tready[unfenced_src]) begin
        if (unfenced_stall_from < 0) unfenced_stall_from = env.now;
        if (env.now - unfenced_stall_from > unfenced_stall_longest)
          unfenced_stall_longest = env.now - unfenced_stall_from;
        if (env.now % 64 == 0) unfenced_check_stall();
      end else begin
        unfenced_stall_from = -1;
      end
    end
  end

  // Counters that do not depend on the outcome of the reset flow. Every port delivers what
  // the pins show, and every node but the source sends every packet it admits.
  task automatic unfenced_counters(int unsigned src);
    logic [31:0] value[NUM_COUNTERS];
    longint modes_total;
    longint finished_total;
    phk_tb_model model;
    model = env.model;
    modes_total = 0;
    finished_total = 0;
    wait_cycles(80);
    for (int n = 0; n < env.nodes; n++) begin
      for (int i = 0; i < NUM_COUNTERS; i++) read_counter(n, i, value[i]);
      modes_total += sent_packets(value);
      finished_total += value[CNT_TX_PACKETS] + value[CNT_TX_DISCARDS];
      if (value[CNT_RX_PACKETS] + value[CNT_RX_DROPS] != model.frames_taken[n] || value[CNT_RX_DROPS] != 0)
        tb_fail($sformatf("node %0d: RX_PACKETS %0d RX_DROPS %0d, %0d frames taken and none dropped", n,
                          value[CNT_RX_PACKETS], value[CNT_RX_DROPS], model.frames_taken[n]));
      if (n != int'(src)) check_admission(n, value, 0);
      if (value[CNT_TX_PACKETS] != model.seen_frames[n] || value[CNT_TX_FLITS] != model.seen_beats[n]
          || value[CNT_TX_ERROR_PACKETS] != model.seen_error_frames[n] || value[CNT_STALL_EVENTS] != 0)
        tb_fail($sformatf("node %0d: TX_PACKETS %0d TX_FLITS %0d TX_ERROR_PACKETS %0d STALL_EVENTS %0d, seen %0d frames %0d beats %0d error frames",
                          n, value[CNT_TX_PACKETS], value[CNT_TX_FLITS], value[CNT_TX_ERROR_PACKETS],
                          value[CNT_STALL_EVENTS], model.seen_frames[n], model.seen_beats[n],
                          model.seen_error_frames[n]));
      if (n == int'(src))
        $display("source node %0d: RX_PACKETS %0d, sent ordered %0d open %0d, ADMIT_WAITS %0d SPACE_REQUESTS %0d", n,
                 value[CNT_RX_PACKETS], value[CNT_ORDERED_SENT], value[CNT_OPEN_SENT], value[CNT_ADMIT_WAITS],
                 value[CNT_SPACE_REQUESTS]);
    end
    $display("counters: %0d packets sent, %0d delivered or discarded", modes_total, finished_total);
  endtask

  // Source s sends to d at load 0.7, three frames in four of class c and the rest of class
  // c + 1 (mod 4), every other source at 0.25 to uniform destinations, and FLOW_RESET names
  // (s, d, c) four times without FLOW_FENCE. The reset flow is free from the first write, and a
  // later write may be refused.
  task automatic test_flow_reset_unfenced();
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned other_cls;
    logic [31:0] flow_word;
    longint last_reset;
    longint start;
    int unsigned in_flight;
    int unsigned other_after;
    int unsigned other_delivered;
    phk_tb_frame frame;
    phk_tb_apb_request reset_write;

    if (!$value$plusargs("src=%d", src)) src = $urandom_range(NODES - 1);
    if (!$value$plusargs("dest=%d", dest)) begin
      dest = $urandom_range(NODES - 2);
      if (dest >= src) dest++;
    end
    if (!$value$plusargs("cls=%d", cls)) cls = $urandom_range(NUM_CLASSES - 1);
    other_cls = (cls + 1) % NUM_CLASSES;
    flow_word = '0;
    flow_word[5:0] = 6'(src);
    flow_word[13:8] = 6'(dest);
    flow_word[17:16] = 2'(cls);
    $display("flow reset without the fence: flow %0d -> %0d class %0d, other class %0d", src, dest, cls, other_cls);

    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_RANDOM;
      env.sinks[p].ready_pct = 50 + $urandom_range(50);
      env.sinks[p].max_low = 2;
      if (p == int'(src)) begin
        load_setup(p, 0.7, 1, 40, dest, cls);
        load_other_cls[p] = other_cls;
        load_other_pct[p] = 25;
      end else begin
        load_setup(p, 0.25, 1, 60, -1, -1);
      end
    end
    env.model.drain_interval = 3;
    env.model.kind(ERR_PROTOCOL, 0);
    env.model.kind(ERR_EGRESS_DROP, 0);
    unfenced_src = src;
    unfenced_stall_from = -1;
    unfenced_stall_longest = 0;
    unfenced_heads = 0;
    unfenced_resolved.delete();
    phk_admit_head_clear();
    unfenced_watch = 1;

    // four resets, the first 600 to 900 cycles in
    start = env.now;
    wait_cycles($urandom_range(900, 600));
    in_flight = env.scoreboard.flows[env.scoreboard.key(src, dest, cls)].size();
    env.scoreboard.free_flow_start(src, dest, cls);
    // A write after the first is refused with PSLVERR while the pair has not drained.
    for (int i = 0; i < UNFENCED_RESETS; i++) begin
      reset_write = new(1, REG_FLOW_RESET, flow_word);
      apb_access(reset_write);
      if (reset_write.slverr && i == 0) tb_fail("the first FLOW_RESET was refused");
      $display("FLOW_RESET %05h written at cycle %0d, %s", flow_word, env.now,
               reset_write.slverr ? "refused" : "taken");
      last_reset = env.now;
      if (i < UNFENCED_RESETS - 1) wait_cycles($urandom_range(250, 150));
    end
    $display("%0d frames of the flow were accepted and not delivered at the first reset", in_flight);
    wait_cycles(UNFENCED_AFTER);

    // the source stops first, so that the others keep the fabric busy while it empties
    load_on[src] = 0;
    while (env.drivers[src].busy()) @(posedge clk);
    load_stop_all();
    start = env.now;
    while (!env.quiet()) begin
      @(posedge clk);
      if (env.now - start > 200000) tb_fail("traffic did not drain");
    end
    wait_cycles(300);
    unfenced_watch = 0;
    env.scoreboard.final_check();

    // frames of the other flow of the source after the last reset
    other_after = 0;
    other_delivered = 0;
    foreach (load_made[src][i]) begin
      frame = load_made[src][i];
      if (frame.cls != other_cls || frame.t_first_in <= last_reset) continue;
      other_after++;
      if (frame.delivered) other_delivered++;
    end
    $display("flow %0d -> %0d class %0d: %0d frames accepted after the last reset, %0d delivered", src, dest, other_cls,
             other_after, other_delivered);
    $display("reset flow: %0d deliveries matched a frame, %0d matched none", env.scoreboard.free_flow_delivered,
             env.scoreboard.free_flow_unmatched);
    $display("longest wait of a presented beat at port %0d: %0d cycles", src, unfenced_stall_longest);
    report_traffic("flow reset without the fence");
    if (other_after == 0 || other_delivered != other_after)
      tb_fail($sformatf("flow %0d -> %0d class %0d delivered %0d of %0d frames accepted after the last reset", src,
                        dest, other_cls, other_delivered, other_after));
    unfenced_counters(src);
    check_kinds();
  endtask

  // Every source saturates with frames of 1 to 6 flits, then rst_n is low for exactly one
  // rising edge. The fabric must then behave as after any reset.
  int unsigned one_edge_low = 0;
  bit one_edge_count = 0;

  always @(posedge clk) if (one_edge_count && !rst_n) one_edge_low++;

  task automatic one_edge_saturate(int unsigned cycles);
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].fast = 1;
      env.generators[p].max_flits = 6;
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
      env.auto_frames[p] = 1000000;
    end
    env.model.drain_interval = 1;
    wait_cycles(cycles);
  endtask

  task automatic test_reset_one_edge();
    phk_tb_frame frames[MAX_NODES];
    phk_tb_apb_request request;
    longint release_edge;

    apb_write(REG_GAP_LIMIT, 12);
    apb_write(REG_STALL_LIMIT, 5000);
    one_edge_saturate(500);

    // rst_n low for one edge, set after the edge's own steps so that exactly the next is low
    @(posedge clk);
    #1;
    for (int p = 0; p < env.nodes; p++) begin
      env.auto_frames[p] = 0;
      env.drivers[p].pending.delete();
    end
    one_edge_low = 0;
    one_edge_count = 1;
    env.reset_left = 0;
    env.rst_n_next = 0;
    @(posedge clk);
    #1;
    if (!env.in_reset) tb_fail("the bench did not lower rst_n");
    $display("rst_n low at the edge of cycle %0d only", env.now);
    for (int p = 0; p < env.nodes; p++) begin
      frames[p] = env.generators[p].make_directed(p, $urandom_range(NODES - 1), $urandom_range(NUM_CLASSES - 1),
                                                  $urandom_range(6, 1), $urandom_range(KEEP_W, 1));
      env.send(frames[p]);
    end
    request = new(0, REG_GAP_LIMIT);
    env.apb.pending.push_back(request);

    // accesses in the first cycle after reset
    do @(posedge clk); while (!request.done);
    one_edge_count = 0;
    if (one_edge_low != 1) tb_fail($sformatf("rst_n was low for %0d edges instead of one", one_edge_low));
    release_edge = env.reset_release;
    if (request.slverr || request.rdata != 32'(GAP_LIMIT_RESET))
      tb_fail($sformatf("GAP_LIMIT read after reset gave %08h error %0d", request.rdata, request.slverr));
    if (release_edge != env.reset_rise + RESET_STAGES)
      tb_fail($sformatf("rst_n rose at %0d and reset ended at %0d", env.reset_rise, release_edge));
    if (request.t_start != release_edge - 1 || apb_waits(request) != 0)
      tb_fail($sformatf("APB access after reset set up after cycle %0d with %0d wait states, expected %0d",
                        request.t_start, apb_waits(request), release_edge - 1));
    for (int p = 0; p < env.nodes; p++)
      if (frames[p].t_first_in != release_edge)
        tb_fail($sformatf("port %0d took its first beat after reset at cycle %0d, expected %0d", p,
                          frames[p].t_first_in, release_edge));
    expect_read(REG_STALL_LIMIT, 32'(STALL_LIMIT_RESET), "STALL_LIMIT after reset");
    drain(20000);
    check_counters();
    check_kinds();

    // saturation again, every frame delivered
    one_edge_saturate(500);
    for (int p = 0; p < env.nodes; p++) env.auto_frames[p] = 0;
    wait_traffic();
    drain();
    report_traffic("after a reset of one edge");
    if (env.scoreboard.good_delivered < 200) tb_fail("too few frames after the reset");
    check_counters();
    check_kinds();
  endtask
