  // reset guard

  localparam int unsigned GUARD_RESETS = 4;
  localparam int unsigned GUARD_MAX_WAITS = 16;
  // the head and acknowledgement probes sit a few cycles from where used changes
  localparam int unsigned GUARD_MARGIN = 4;
  localparam int unsigned GUARD_IDLE_RUN = 8;

  bit guard_watch = 0;
  int unsigned guard_src;
  int unsigned guard_dest;
  int guard_in_flight;
  longint guard_idle_last;
  int unsigned guard_idle_run;
  longint guard_drained_at;

  // Packets of the pair from the probes, sent heads less acknowledgements at the source. The
  // source heads also feed the stall check of the unfenced reset test.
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
    int acker;
    if (guard_watch && !env.in_reset) begin
      while (phk_admit_head_next(node, send_time, vc, birth, src, dest, cls, seq, len, mode) != 0) begin
        if (node == int'(unfenced_src)) unfenced_heads++;
        if (node == int'(guard_src) && dest == int'(guard_dest)) guard_in_flight++;
      end
      while (phk_admit_ack_next(node, send_time, acker, cls, mode) != 0)
        if (node == int'(guard_src) && acker == int'(guard_dest)) guard_in_flight--;
      if (guard_in_flight < 0) tb_fail($sformatf("pair %0d -> %0d has more acknowledgements than heads", guard_src, guard_dest));
      if (guard_in_flight == 0) begin
        guard_idle_last = env.now;
        guard_idle_run++;
        if (guard_idle_run == GUARD_IDLE_RUN) guard_drained_at = env.now;
      end else begin
        guard_idle_run = 0;
      end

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

  // Port 2 sends to port 1 at load 0.7, three frames in four of class 0 and the rest of class
  // 1, every other port at 0.25 to uniform destinations, and FLOW_RESET names (2, 1, 0) four
  // times without the fence. The first write must be taken. A later write must be refused when
  // a packet of the pair was outstanding from the last taken write to its own end, and taken
  // when the pair had drained in between. Other flows, the stall bound of port 2 and the
  // counters are checked as in the unfenced reset test, and the proper procedure afterwards
  // must be taken.
  task automatic test_flow_reset_guard();
    int unsigned cls;
    int unsigned other_cls;
    logic [31:0] flow_word;
    longint last_taken;
    longint start;
    int unsigned refused;
    int unsigned taken;
    int unsigned checked;
    int unsigned other_after;
    int unsigned other_delivered;
    bit busy_throughout;
    bit drained_between;
    bit drained;
    string note;
    phk_tb_apb_request request;
    phk_tb_frame frame;

    if (!$value$plusargs("src=%d", guard_src)) guard_src = 2;
    if (!$value$plusargs("dest=%d", guard_dest)) guard_dest = 1;
    if (!$value$plusargs("cls=%d", cls)) cls = 0;
    other_cls = (cls + 1) % NUM_CLASSES;
    flow_word = '0;
    flow_word[5:0] = 6'(guard_src);
    flow_word[13:8] = 6'(guard_dest);
    flow_word[17:16] = 2'(cls);
    $display("guarded flow reset: flow %0d -> %0d class %0d, other class %0d", guard_src, guard_dest, cls,
             other_cls);

    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_RANDOM;
      env.sinks[p].ready_pct = 50 + $urandom_range(50);
      env.sinks[p].max_low = 2;
      if (p == int'(guard_src)) begin
        load_setup(p, 0.7, 1, 40, guard_dest, cls);
        load_other_cls[p] = other_cls;
        load_other_pct[p] = 25;
      end else begin
        load_setup(p, 0.25, 1, 60, -1, -1);
      end
    end
    env.model.drain_interval = 3;
    env.model.kind(ERR_PROTOCOL, 0);
    env.model.kind(ERR_EGRESS_DROP, 0);
    unfenced_src = guard_src;
    unfenced_stall_from = -1;
    unfenced_stall_longest = 0;
    unfenced_heads = 0;
    unfenced_resolved.delete();
    phk_admit_head_clear();
    phk_admit_ack_keep(1);
    guard_in_flight = 0;
    guard_idle_last = env.now;
    guard_idle_run = 0;
    guard_drained_at = -1;
    guard_watch = 1;

    // four writes, the first 600 to 900 cycles in
    wait_cycles($urandom_range(900, 600));
    env.scoreboard.free_flow_start(guard_src, guard_dest, cls);
    last_taken = -1;
    refused = 0;
    taken = 0;
    checked = 0;
    for (int i = 0; i < GUARD_RESETS; i++) begin
      request = new(1, REG_FLOW_RESET, flow_word);
      apb_access(request);
      busy_throughout = last_taken >= 0 && guard_in_flight > 0 &&
          guard_idle_last < last_taken - longint'(GUARD_MARGIN);
      drained_between = last_taken < 0 ||
          (guard_drained_at >= last_taken + longint'(GUARD_MARGIN + GUARD_IDLE_RUN) &&
           guard_drained_at <= request.t_start - longint'(GUARD_MARGIN));
      if (last_taken < 0) note = "the first write";
      else if (busy_throughout) note = "outstanding since the last taken write";
      else if (drained_between) note = "drained since the last taken write";
      else note = "outcome free";
      $display("FLOW_RESET %05h set up at cycle %0d, %s after %0d wait states, %0d packets of the pair outstanding, %s",
               flow_word, request.t_start, request.slverr ? "refused" : "taken", apb_waits(request), guard_in_flight,
               note);
      if (apb_waits(request) > GUARD_MAX_WAITS)
        tb_fail($sformatf("FLOW_RESET took %0d wait states", apb_waits(request)));
      if (busy_throughout && !request.slverr)
        tb_fail($sformatf("FLOW_RESET %0d taken while packets of %0d -> %0d were outstanding since the write taken at %0d",
                          i, guard_src, guard_dest, last_taken));
      if (drained_between && request.slverr)
        tb_fail($sformatf("FLOW_RESET %0d refused although %0d -> %0d drained at cycle %0d", i, guard_src, guard_dest,
                          guard_drained_at));
      if (busy_throughout || drained_between) checked++;
      if (request.slverr) begin
        refused++;
      end else begin
        taken++;
        last_taken = request.t_end;
      end
      if (i < GUARD_RESETS - 1) wait_cycles($urandom_range(250, 150));
    end
    if (refused == 0) tb_fail("no FLOW_RESET write was refused");
    $display("%0d writes taken, %0d refused, %0d with a decided outcome", taken, refused, checked);
    wait_cycles(UNFENCED_AFTER);

    // the source stops first, so that the others keep the fabric busy while it empties
    load_on[guard_src] = 0;
    while (env.drivers[guard_src].busy()) @(posedge clk);
    load_stop_all();
    start = env.now;
    while (!env.quiet()) begin
      @(posedge clk);
      if (env.now - start > 200000) tb_fail("traffic did not drain");
    end
    wait_cycles(300);
    guard_watch = 0;
    phk_admit_ack_keep(0);
    env.scoreboard.final_check();

    // frames of the other class of the pair after the last write
    other_after = 0;
    other_delivered = 0;
    foreach (load_made[guard_src][i]) begin
      frame = load_made[guard_src][i];
      if (frame.cls != other_cls || frame.t_first_in <= request.t_end) continue;
      other_after++;
      if (frame.delivered) other_delivered++;
    end
    $display("flow %0d -> %0d class %0d: %0d frames accepted after the last write, %0d delivered", guard_src,
             guard_dest, other_cls, other_after, other_delivered);
    $display("reset flow: %0d deliveries matched a frame, %0d matched none", env.scoreboard.free_flow_delivered,
             env.scoreboard.free_flow_unmatched);
    $display("longest wait of a presented beat at port %0d: %0d cycles", guard_src, unfenced_stall_longest);
    report_traffic("guarded flow reset");
    if (other_after == 0 || other_delivered != other_after)
      tb_fail($sformatf("flow %0d -> %0d class %0d delivered %0d of %0d frames accepted after the last write",
                        guard_src, guard_dest, other_cls, other_delivered, other_after));
    unfenced_counters(guard_src);
    check_kinds();

    // the proper procedure is taken without wait states
    apb_write(REG_FLOW_FENCE, flow_word);
    start = env.now;
    do begin
      read_drained(guard_src, guard_dest, drained);
      if (env.now - start > 20000) tb_fail($sformatf("DRAINED bit %0d of node %0d still reads 0", guard_dest, guard_src));
    end while (!drained);
    apb_write(REG_FLOW_RESET, flow_word);
    $display("fence, DRAINED and FLOW_RESET of %0d -> %0d class %0d taken", guard_src, guard_dest, cls);
  endtask
