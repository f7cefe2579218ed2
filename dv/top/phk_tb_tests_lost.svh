  // state table words lost in both copies

  localparam int unsigned LOST_FENCED_KIND = 16;
  localparam logic [APB_ADDR_W-1:0] LOST_FLOW_RESET = 16'h0034;
  localparam int unsigned LOST_LATER = 4;
  localparam int unsigned LOST_STREAM = 24;
  localparam int unsigned LOST_STREAM_FLITS = 20;
  localparam int unsigned LOST_TARGET_FLITS = 24;
  localparam int unsigned LOST_REPORTED = 4;

  int unsigned lost_src;
  int unsigned lost_dest;
  int unsigned lost_cls;
  int unsigned lost_peer;
  bit lost_peer_is_dest;
  phk_tb_frame lost_flow[$];
  phk_tb_frame lost_stream[$];

  function automatic bit lost_at_source(state_ram_e ram);
    return ram inside {STATE_SENT_HEAD, STATE_SENT_ACK, STATE_ACKED_HEAD, STATE_ACKED_ACK};
  endfunction

  function automatic bit lost_at_decision(state_ram_e ram);
    return ram inside {STATE_EXPECTED_SELECT, STATE_EXPECTED_CHECK};
  endfunction

  function automatic bit lost_fences(state_ram_e ram);
    return lost_at_source(ram) || lost_at_decision(ram);
  endfunction

  function automatic logic [31:0] lost_log(int unsigned kind, int unsigned node, logic [15:0] detail);
    logic [31:0] word;
    word = '0;
    word[31] = 1;
    word[28:24] = 5'(kind);
    word[21:16] = 6'(node);
    word[15:0] = detail;
    return word;
  endfunction

  function automatic logic [15:0] fence_detail(int unsigned node, int unsigned cls, bit start, int unsigned table_number);
    return {8'(node), 4'(cls), start, start ? 3'(table_number) : 3'd0};
  endfunction

  function automatic phk_tb_frame lost_frame(int unsigned flits);
    phk_tb_frame frame;
    frame = env.generators[lost_src].make_directed(lost_src, lost_dest, lost_cls, flits, $urandom_range(KEEP_W, 1));
    lost_flow.push_back(frame);
    return frame;
  endfunction

  // drain, naming the good frames still pending when it does not
  task automatic lost_drain(longint limit, string what);
    longint start;
    start = env.now;
    while (!env.quiet() && env.now - start < limit) @(posedge clk);
    if (!env.quiet())
      foreach (env.scoreboard.flows[k])
        foreach (env.scoreboard.flows[k][i])
          if (env.scoreboard.flows[k][i].outcome == OUTCOME_GOOD && !env.scoreboard.flows[k][i].resolved)
            $display("%s: %s still pending at cycle %0d", what, env.scoreboard.flows[k][i].describe(), env.now);
    drain(limit);
  endtask

  // A destination fence retires the packet, so it must never appear at the port. The model
  // classifies a frame again when it is accepted, so a frame not yet accepted is freed then.
  function automatic void lost_free(phk_tb_frame frame);
    if (frame.t_first_in >= 0) env.model.release_frame(frame);
    else env.scoreboard.free_early.push_back(frame);
  endfunction

  function automatic void lost_retire(phk_tb_frame frame);
    if (frame.t_first_in >= 0) env.model.release_frame(frame);
    env.scoreboard.retire_only.push_back(frame);
  endfunction

  task automatic lost_arm(state_ram_e ram, int unsigned node, int flip_a, int flip_b, output int slots[2]);
    for (int copy = 0; copy < 2; copy++) begin
      slots[copy] = phk_fault_pkg::phk_fault_add(state_ram_path(ram, node, copy), 0, 0, 0, flip_a, flip_b);
      if (slots[copy] < 0) tb_fail("no free fault slot");
    end
  endtask

  task automatic lost_applied(state_ram_e ram, int unsigned node, int slots[2], int unsigned limit);
    for (int copy = 0; copy < 2; copy++) wait_applied(slots[copy], state_ram_path(ram, node, copy), limit);
  endtask

  // IRQ_STATUS against the model, with the fence kind checked apart because the bench
  // may be built with a kind list that ends before it
  task automatic lost_kinds(bit fenced_must, bit fenced_may);
    logic [31:0] status;
    apb_read(REG_IRQ_STATUS, status);
    for (int k = 0; k < 16; k++) begin
      if (env.model.kind_must[k] && !status[k])
        tb_fail($sformatf("IRQ_STATUS %05h lacks kind %s", status[16:0], err_kind_e'(k)));
      if (status[k] && !env.model.kind_may[k])
        tb_fail($sformatf("IRQ_STATUS %05h has unexpected kind %s", status[16:0], err_kind_e'(k)));
    end
    if (fenced_must && !status[LOST_FENCED_KIND]) tb_fail($sformatf("IRQ_STATUS %05h lacks FLOW_FENCED", status[16:0]));
    if (!fenced_may && status[LOST_FENCED_KIND]) tb_fail($sformatf("IRQ_STATUS %05h has FLOW_FENCED", status[16:0]));
    if (status[31:17] != 0) tb_fail("IRQ_STATUS reserved bits set");
  endtask

  // Counters of every node. Frames dropped at a fenced source count in RX_PACKETS, RX_FLITS
  // and RX_DROPS but in neither mode counter.
  task automatic lost_counters();
    logic [31:0] value[NUM_COUNTERS];
    longint rx_total;
    longint finished_total;
    phk_tb_model model;
    model = env.model;
    rx_total = 0;
    finished_total = 0;
    wait_cycles(80);
    for (int n = 0; n < env.nodes; n++) begin
      for (int i = 0; i < NUM_COUNTERS; i++) read_counter(n, i, value[i]);
      rx_total += value[CNT_RX_PACKETS];
      finished_total += value[CNT_TX_PACKETS] + value[CNT_TX_DISCARDS] + model.fenced_drops[n];
      check_admission(n, value, model.fenced_drops[n]);
      if (value[CNT_RX_PACKETS] + value[CNT_RX_DROPS] != model.frames_taken[n] + model.fenced_drops[n])
        tb_fail($sformatf("node %0d: RX_PACKETS %0d + RX_DROPS %0d, %0d frames taken of which %0d fenced", n,
                          value[CNT_RX_PACKETS], value[CNT_RX_DROPS], model.frames_taken[n], model.fenced_drops[n]));
      if (value[CNT_RX_DROPS] != model.drops_fixed[n] || value[CNT_RX_ERROR_TAILS] != 0)
        tb_fail($sformatf("node %0d: RX_DROPS %0d RX_ERROR_TAILS %0d, expected %0d drops", n, value[CNT_RX_DROPS],
                          value[CNT_RX_ERROR_TAILS], model.drops_fixed[n]));
      if (value[CNT_RX_FLITS] != model.good_flits_in[n] + model.free_flits_in[n] + model.fenced_flits[n])
        tb_fail($sformatf("node %0d: RX_FLITS %0d, expected %0d", n, value[CNT_RX_FLITS],
                          model.good_flits_in[n] + model.free_flits_in[n] + model.fenced_flits[n]));
      if (value[CNT_ECC_CORRECTED] != model.ecc_single_at[n] || value[CNT_ECC_UNCORRECTED] != model.ecc_double_at[n]
          || value[CNT_HDR_REPAIRS] != 0)
        tb_fail($sformatf("node %0d: ECC_CORRECTED %0d ECC_UNCORRECTED %0d HDR_REPAIRS %0d, expected %0d %0d 0", n,
                          value[CNT_ECC_CORRECTED], value[CNT_ECC_UNCORRECTED], value[CNT_HDR_REPAIRS],
                          model.ecc_single_at[n], model.ecc_double_at[n]));
      if (value[CNT_TX_PACKETS] != model.seen_frames[n] || value[CNT_TX_FLITS] != model.seen_beats[n]
          || value[CNT_TX_ERROR_PACKETS] != model.seen_error_frames[n] || value[CNT_STALL_EVENTS] != 0)
        tb_fail($sformatf("node %0d: TX_PACKETS %0d TX_FLITS %0d TX_ERROR_PACKETS %0d STALL_EVENTS %0d, seen %0d frames %0d beats %0d error frames",
                          n, value[CNT_TX_PACKETS], value[CNT_TX_FLITS], value[CNT_TX_ERROR_PACKETS],
                          value[CNT_STALL_EVENTS], model.seen_frames[n], model.seen_beats[n],
                          model.seen_error_frames[n]));
      if (value[CNT_TX_DISCARDS] != model.lost_to[n])
        tb_fail($sformatf("node %0d: TX_DISCARDS %0d, %0d packets retired", n, value[CNT_TX_DISCARDS],
                          model.lost_to[n]));
    end
    if (rx_total != finished_total)
      tb_fail($sformatf("RX_PACKETS total %0d, delivered, retired and fenced %0d", rx_total, finished_total));
  endtask

  // The delivered packets of a fenced flow must be a prefix of its sequence.
  task automatic lost_prefix(bit strict, output int unsigned delivered, output int unsigned retired);
    delivered = 0;
    retired = 0;
    foreach (lost_flow[i]) begin
      if (lost_flow[i].outcome == OUTCOME_DROP) continue;
      if (lost_flow[i].delivered) begin
        if (strict && retired != 0)
          tb_fail($sformatf("%s was delivered after %0d earlier packets of its flow were retired",
                            lost_flow[i].describe(), retired));
        delivered++;
      end else begin
        retired++;
      end
    end
  endtask

  // Frames of another flow beside the flow under test, which sends its later frames among
  // them. Returns the cycles from the first frame accepted to the last beat delivered.
  task automatic lost_traffic(bit retire, output longint span);
    phk_tb_frame frame;
    longint first;
    longint last;
    int unsigned later;
    lost_stream.delete();
    later = 0;
    for (int i = 0; i < LOST_STREAM; i++) begin
      if (i % 6 == 1 && later < LOST_LATER) begin
        frame = lost_frame($urandom_range(12, 1));
        if (retire) lost_retire(frame);
        env.send(frame);
        later++;
      end
      if (lost_peer_is_dest)
        frame = env.generators[lost_src].make_directed(lost_src, lost_peer, lost_cls, LOST_STREAM_FLITS, KEEP_W);
      else
        frame = env.generators[lost_peer].make_directed(lost_peer, lost_dest, lost_cls, LOST_STREAM_FLITS, KEEP_W);
      lost_stream.push_back(frame);
      env.send(frame);
    end
    lost_drain(40000, "other flow");
    first = lost_stream[0].t_first_in;
    last = 0;
    foreach (lost_stream[i]) begin
      if (!lost_stream[i].delivered) tb_fail($sformatf("%s of the other flow was not delivered", lost_stream[i].describe()));
      if (lost_stream[i].t_first_out + LOST_STREAM_FLITS > last) last = lost_stream[i].t_first_out + LOST_STREAM_FLITS;
    end
    span = last - first;
  endtask

  // Tables 0 and 1 at the source. The damaged write is the head of the first packet for
  // table 0 and its acknowledgement for table 1. The next read of the RAM loses the word: the
  // head of the second packet, or the acknowledgement of the first (table 0) or of the second
  // (table 1). Frames of the flow from then on are dropped at admission.
  task automatic lost_source(state_ram_e ram, bit with_fault, int flip_a, int flip_b, output longint span);
    int slots[2];
    if (with_fault) lost_arm(ram, lost_src, flip_a, flip_b, slots);
    env.send(lost_frame($urandom_range(8, 1)));
    lost_drain(20000, "first packet");
    if (with_fault) lost_applied(ram, lost_src, slots, 0);

    if (with_fault && ram != STATE_ACKED_ACK) env.model.fence(lost_src, lost_dest, lost_cls, 1);
    env.send(lost_frame($urandom_range(8, 1)));
    lost_drain(20000, "second packet");
    if (with_fault) env.model.fence(lost_src, lost_dest, lost_cls, 1);
    lost_traffic(0, span);
  endtask

  // Table 4 at the destination, as in the state_ecc case. The damaged write is the advance
  // made by the first packet, or in the promotion bank by the promotion of an ordered packet
  // that overtook its open predecessor. The second packet is held unacknowledged at the
  // stopped sink and its decision reads the word, and the third is sent ordered behind it. A
  // lost word fences the flow at the second decision, so both are retired.
  task automatic lost_expected(state_ram_e ram, bit with_fault, int flip_a, int flip_b, output longint span);
    int slots[2];
    logic [31:0] earlier;
    int unsigned opens;
    int unsigned ordereds;
    phk_tb_frame pair[$];
    phk_tb_frame second;
    phk_tb_frame third;

    if (ram == STATE_EXPECTED_CHECK) begin
      overtake(lost_src, lost_dest, lost_cls, pair, opens, ordereds);
      foreach (pair[i]) lost_flow.push_back(pair[i]);
      if (with_fault) lost_arm(ram, lost_dest, flip_a, flip_b, slots);
      overtake_release(pair[pair.size()-2], pair[pair.size()-1]);
    end else begin
      if (with_fault) lost_arm(ram, lost_dest, flip_a, flip_b, slots);
      env.send(lost_frame($urandom_range(8, 1)));
    end
    lost_drain(20000, "first packet");
    if (with_fault) lost_applied(ram, lost_dest, slots, 0);
    read_counter(lost_dest, CNT_ECC_UNCORRECTED, earlier);

    env.sinks[lost_dest].mode = SINK_DEAD;
    second = lost_frame(VC_DEPTH);
    third = lost_frame($urandom_range(8, 1));
    if (with_fault) begin
      lost_retire(second);
      lost_retire(third);
    end
    env.send(second);
    if (with_fault) wait_state_count(lost_dest, 1, earlier, 400);
    else wait_cycles(150);
    env.send(third);
    wait_cycles(150);
    env.sinks[lost_dest].mode = SINK_ALWAYS;
    lost_drain(20000, "held packets");
    lost_traffic(with_fault, span);
  endtask

  // Tables 2 and 3 at the destination, as in the state_ecc case, with the target behind two
  // packets of another source at the stopped sink. A lost word retires the target, whose
  // pages must come back to the store and whose acknowledgement must give its source back
  // its space.
  task automatic lost_descriptor(state_ram_e ram, bit with_fault, int flip_a, int flip_b, output longint span);
    int unsigned lead;
    int unsigned avoid[$];
    int slots[2];
    phk_tb_frame target;

    avoid = '{lost_src, lost_dest};
    lead = other_node(avoid);
    env.sinks[lost_dest].mode = SINK_DEAD;
    env.send(env.generators[lead].make_directed(lead, lost_dest, lost_cls, VC_DEPTH, KEEP_W));
    env.send(env.generators[lead].make_directed(lead, lost_dest, (lost_cls + 1) % NUM_CLASSES, 2, KEEP_W));
    wait_cycles(150);

    target = lost_frame(LOST_TARGET_FLITS);
    if (with_fault) begin
      for (int copy = 0; copy < 2; copy++) begin
        if (ram == STATE_STATIC)
          slots[copy] = phk_fault_pkg::phk_fault_add(state_ram_path(ram, lost_dest, copy), 0, 8,
                                                     (lost_src << 2) | lost_cls, flip_a, flip_b);
        else slots[copy] = phk_fault_pkg::phk_fault_add(state_ram_path(ram, lost_dest, copy), 2, 1, 1, flip_a, flip_b);
        if (slots[copy] < 0) tb_fail("no free fault slot");
      end
      lost_retire(target);
    end
    env.send(target);
    if (with_fault) lost_applied(ram, lost_dest, slots, 300);
    else wait_cycles(30);
    wait_cycles(20);
    env.sinks[lost_dest].mode = SINK_ALWAYS;
    lost_drain(20000, "descriptor target");
    lost_traffic(0, span);
    lost_full_size();
  endtask

  // Every page of the store at the stopped sink: a packet of the share from every other
  // source, one into the 2 pages of the own port, and the pool of 74 taken by a 288-flit packet
  // (72 pages) and an 8-flit one. A store that lost pages to the retired target runs out
  // before the last head, and one that counts pages it does not have writes over live data.
  // Every packet of the share asks ahead for 12, and leases left from earlier traffic stay,
  // but none of those is used by a packet, so the RECALLs of the requests that do not fit
  // bring them back until the 288-flit packet is granted.
  task automatic lost_full_size();
    int unsigned avoid[$];
    int unsigned last;
    phk_tb_frame frames[$];

    avoid = '{lost_dest, lost_peer};
    last = other_node(avoid);
    env.sinks[lost_dest].mode = SINK_DEAD;
    for (int p = 0; p < env.nodes; p++)
      frames.push_back(env.generators[p].make_directed(p, lost_dest, (lost_cls + 1) % NUM_CLASSES,
                                                       p == int'(lost_dest) ? 8 : 4 * share_pages(NODES), KEEP_W));
    frames.push_back(env.generators[lost_peer].make_directed(lost_peer, lost_dest, lost_cls, MAX_FLITS, KEEP_W));
    frames.push_back(env.generators[last].make_directed(last, lost_dest, lost_cls, 8, KEEP_W));
    foreach (frames[i]) env.send(frames[i]);
    wait_cycles(1000);
    foreach (frames[i])
      if (frames[i].t_first_out >= 0) tb_fail($sformatf("%s left the stopped sink", frames[i].describe()));
    env.sinks[lost_dest].mode = SINK_ALWAYS;
    lost_drain(20000, "full store");
    foreach (frames[i])
      if (!frames[i].delivered)
        tb_fail($sformatf("port %0d did not deliver %s after a full store", lost_dest, frames[i].describe()));
    $display("port %0d took every page of its store after the descriptor case", lost_dest);
  endtask

  task automatic lost_phase(state_ram_e ram, bit with_fault, int flip_a, int flip_b, output longint span);
    int unsigned node;
    int unsigned delivered;
    int unsigned retired;
    int unsigned table_number;
    longint reports;
    logic [31:0] value;

    clear_all_counters();
    clear_errors();
    lost_flow.delete();
    env.scoreboard.retire_only.delete();
    env.scoreboard.free_early.delete();
    table_number = state_table(ram);
    node = lost_at_source(ram) ? lost_src : lost_dest;
    case (ram)
      STATE_SENT_HEAD, STATE_SENT_ACK, STATE_ACKED_HEAD, STATE_ACKED_ACK:
        lost_source(ram, with_fault, flip_a, flip_b, span);
      STATE_STATIC, STATE_PROGRESS: lost_descriptor(ram, with_fault, flip_a, flip_b, span);
      default: lost_expected(ram, with_fault, flip_a, flip_b, span);
    endcase

    lost_prefix(with_fault && !(ram inside {STATE_STATIC, STATE_PROGRESS}), delivered, retired);
    $display("%s %s: flow %0d -> %0d class %0d, %0d delivered, %0d retired, %0d dropped at admission, other flow %0d cycles",
             ram.name(), with_fault ? "lost in both copies" : "without a fault", lost_src, lost_dest, lost_cls,
             delivered, retired, env.model.fenced_drops[lost_src], span);
    // Every head of a fenced flow is still decided against the lost word, which is never
    // written again, so each frame dropped at the source and each head retired at the
    // destination counts once more. No packet of the flow waits at the destination when
    // the fence starts, so every retired packet was decided.
    if (with_fault && ram inside {STATE_SENT_HEAD, STATE_ACKED_HEAD})
      env.model.ecc_double_at[node] += env.model.fenced_drops[lost_src];
    else if (with_fault && lost_at_decision(ram)) env.model.ecc_double_at[node] += retired;
    else if (with_fault) env.model.ecc_double_at[node]++;
    if (with_fault && lost_at_decision(ram)) env.model.kind(ERR_EGRESS_DROP, 1);
    // every kind found in a cycle sets its bit, so the lost read shows as a double error too
    if (with_fault) env.model.kind(ERR_ECC_DOUBLE, 1);
    lost_counters();
    lost_kinds(with_fault && lost_fences(ram), with_fault && lost_fences(ram));
    if (!with_fault) begin
      if (retired != 0) tb_fail($sformatf("%0d packets of the flow were lost without a fault", retired));
      return;
    end

    // first error and the reports behind it
    apb_read(REG_ERR_LOG0, value);
    apb_read(REG_ERR_LOG1, reports);
    if (lost_at_source(ram)) begin
      if (value !== lost_log(LOST_FENCED_KIND, node, fence_detail(lost_dest, lost_cls, 1, table_number)))
        tb_fail($sformatf("ERR_LOG0 %08h, expected the fence start %08h", value,
                          lost_log(LOST_FENCED_KIND, node, fence_detail(lost_dest, lost_cls, 1, table_number))));
      if (retired != 0) tb_fail($sformatf("%0d packets of a flow fenced at its source were retired", retired));
      // A dropped frame whose head reads the lost word reports the double error beside the
      // fence, and the acknowledgement read that loses its word reports both once.
      if (reports != (ram inside {STATE_SENT_HEAD, STATE_ACKED_HEAD} ? 2 * env.model.fenced_drops[lost_src]
                                                                       : env.model.fenced_drops[lost_src] + 2))
        tb_fail($sformatf("ERR_LOG1 counted %0d reports for %0d frames dropped at admission", reports,
                          env.model.fenced_drops[lost_src]));
    end else if (lost_at_decision(ram)) begin
      if (value !== lost_log(LOST_FENCED_KIND, node, fence_detail(lost_src, lost_cls, 1, table_number)))
        tb_fail($sformatf("ERR_LOG0 %08h, expected the fence start %08h", value,
                          lost_log(LOST_FENCED_KIND, node, fence_detail(lost_src, lost_cls, 1, table_number))));
      if (retired < LOST_LATER + 1)
        tb_fail($sformatf("only %0d packets of the fenced flow were retired", retired));
      // The head that starts the fence reports the fence, its drop and the double error of its
      // read in one cycle, and every later retired head the fence and the double error.
      if (reports != 2 * retired + 1)
        tb_fail($sformatf("ERR_LOG1 counted %0d reports for %0d retired packets", reports, retired));
    end else begin
      if (value !== lost_log(ERR_ECC_DOUBLE, node, ecc_detail(STATE_PLACE, table_number)))
        tb_fail($sformatf("ERR_LOG0 %08h, expected %08h", value,
                          lost_log(ERR_ECC_DOUBLE, node, ecc_detail(STATE_PLACE, table_number))));
      if (retired != 1 || reports != 1)
        tb_fail($sformatf("%0d packets retired and %0d reports after a lost descriptor word", retired, reports));
    end
  endtask

  // Steps 2 and 3 of the reset procedure. The traffic of the test has drained, so the line
  // card holds no frame of the pair, and DRAINED must reach 1 even with an admission word lost.
  task automatic lost_fence_drained(logic [31:0] command);
    bit drained;
    longint start;
    longint polls;
    if (drain_queued(lost_src, lost_dest, 0)) tb_fail("the line card still holds a frame from the source to the port");
    apb_write(DRAIN_FLOW_FENCE, command);
    expect_read(DRAIN_FLOW_FENCE, command, "FLOW_FENCE");
    env.model.fence(lost_src, lost_dest, lost_cls, 1);
    start = env.now;
    polls = 0;
    do begin
      read_drained(lost_src, lost_dest, drained);
      polls++;
      if (env.now - start > 20000)
        tb_fail($sformatf("DRAINED bit %0d of node %0d still reads 0 after 20000 cycles", lost_dest, lost_src));
    end while (!drained);
    $display("DRAINED bit %0d of node %0d read 1 after %0d reads over %0d cycles", lost_dest, lost_src, polls,
             env.now - start);
  endtask

  // FLOW_RESET once the flow has drained, then the flow starts again from sequence number 0
  task automatic lost_recover(bit procedure);
    logic [31:0] command;
    logic [31:0] reports;
    logic [31:0] modes[4];
    phk_tb_frame frame;

    wait_cycles(100);
    command = '0;
    command[5:0] = 6'(lost_src);
    command[13:8] = 6'(lost_dest);
    command[17:16] = 2'(lost_cls);
    if (procedure) lost_fence_drained(command);
    apb_write(LOST_FLOW_RESET, command);
    expect_read(LOST_FLOW_RESET, command, "FLOW_RESET");
    wait_cycles(16);
    env.model.fence(lost_src, lost_dest, lost_cls, 0);
    if (procedure) begin
      apb_write(REG_ERR_LOG0, 0);
      expect_read(REG_ERR_LOG0, 0, "ERR_LOG0 after its clear");
      clear_landed();
    end
    apb_read(REG_ERR_LOG1, reports);
    read_modes(lost_src, modes);

    lost_flow.delete();
    for (int i = 0; i < 3; i++) begin
      frame = lost_frame($urandom_range(24, 1));
      env.send(frame);
      lost_drain(20000, "after FLOW_RESET");
      if (!frame.delivered) tb_fail($sformatf("%s after FLOW_RESET was not delivered", frame.describe()));
    end
    check_modes(lost_src, modes, 3, 0);
    if (procedure) expect_numbers(lost_src, lost_dest, lost_cls, 3, "after FLOW_RESET");
    expect_read(REG_ERR_LOG1, reports, "ERR_LOG1 after FLOW_RESET");
    lost_counters();
    $display("flow %0d -> %0d class %0d delivers again after FLOW_RESET %08h", lost_src, lost_dest, lost_cls,
             command);
  endtask

  task automatic lost_setup(state_ram_e ram, output int flip_a, output int flip_b);
    int unsigned width;
    int unsigned avoid[$];
    env.model.drain_interval = 963;
    apb_write(REG_STALL_LIMIT, 1088 * 963);
    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    wait_cycles(1000);

    if (ram == STATE_EXPECTED_CHECK) begin
      overtake_flow(lost_src, lost_dest, lost_cls);
      avoid = '{lost_src, lost_dest};
      lost_peer = other_node(avoid);
    end else begin
      lost_src = $urandom_range(env.nodes - 1);
      avoid = '{lost_src};
      lost_dest = other_node(avoid);
      avoid.push_back(lost_dest);
      lost_peer = other_node(avoid);
      lost_cls = $urandom_range(NUM_CLASSES - 1);
    end
    lost_peer_is_dest = lost_at_source(ram);
    width = state_code_width(ram);
    flip_a = $urandom_range(width - 1);
    do flip_b = $urandom_range(width - 1); while (flip_b == flip_a);
    $display("%s: flow %0d -> %0d class %0d, other flow %0d %s %0d, bits %0d %0d in both copies", ram.name(), lost_src,
             lost_dest, lost_cls, lost_peer_is_dest ? lost_src : lost_peer, "->",
             lost_peer_is_dest ? lost_peer : lost_dest, flip_a, flip_b);
  endtask

  task automatic test_state_lost();
    int unsigned ram_index;
    int flip_a;
    int flip_b;
    longint plain_span;
    longint fault_span;
    state_ram_e ram;

    if (!$value$plusargs("ram=%d", ram_index)) ram_index = 0;
    if (ram_index > int'(STATE_EXPECTED_CHECK)) tb_fail($sformatf("no state table RAM %0d", ram_index));
    ram = state_ram_e'(ram_index);
    lost_setup(ram, flip_a, flip_b);

    lost_phase(ram, 0, flip_a, flip_b, plain_span);
    lost_phase(ram, 1, flip_a, flip_b, fault_span);
    $display("other flow: %0d cycles without the fault, %0d with it", plain_span, fault_span);
    if (fault_span > plain_span + plain_span / 20 + 16)
      tb_fail($sformatf("the other flow took %0d cycles beside the lost word against %0d without it", fault_span,
                        plain_span));
    lost_recover($test$plusargs("procedure"));
    report_traffic("state_lost");
  endtask

  // Once a flow is fenced at its destination, each packet of it that is retired there reports
  // FLOW_FENCED without the start bit and no EGRESS_DROP, beside the double error of the read
  // of its decision. The later packets go one at a time so that each is sent open and its own
  // reports can be told apart.
  task automatic test_state_fenced_report();
    int flip_a;
    int flip_b;
    longint span;
    logic [31:0] earlier;
    logic [31:0] after;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] reports;
    logic [31:0] expected;
    phk_tb_frame frame;

    lost_setup(STATE_EXPECTED_SELECT, flip_a, flip_b);
    lost_phase(STATE_EXPECTED_SELECT, 1, flip_a, flip_b, span);

    clear_errors();
    read_counter(lost_dest, CNT_TX_DISCARDS, earlier);
    for (int i = 0; i < LOST_REPORTED; i++) begin
      frame = lost_frame($urandom_range(12, 1));
      lost_retire(frame);
      env.send(frame);
      wait_accepted(frame, "later packet");
      wait_cycles(300);
    end
    wait_cycles(100);

    read_counter(lost_dest, CNT_TX_DISCARDS, after);
    apb_read(REG_IRQ_STATUS, status);
    apb_read(REG_ERR_LOG0, value);
    apb_read(REG_ERR_LOG1, reports);
    expected = lost_log(LOST_FENCED_KIND, lost_dest, fence_detail(lost_src, lost_cls, 0, 0));
    $display("%0d later packets of the fenced flow: TX_DISCARDS %0d, IRQ_STATUS %05h, ERR_LOG0 %08h, ERR_LOG1 %0d",
             LOST_REPORTED, after - earlier, status[16:0], value, reports);
    if (after - earlier != LOST_REPORTED)
      tb_fail($sformatf("TX_DISCARDS rose by %0d for %0d retired packets", after - earlier, LOST_REPORTED));
    if (status[ERR_EGRESS_DROP]) tb_fail("a packet retired by the destination fence raised EGRESS_DROP");
    if (status != ((32'(1) << LOST_FENCED_KIND) | (32'(1) << ERR_ECC_DOUBLE)))
      tb_fail($sformatf("IRQ_STATUS %05h, expected FLOW_FENCED and ECC_DOUBLE only", status[16:0]));
    if (value !== expected) tb_fail($sformatf("ERR_LOG0 %08h, expected %08h", value, expected));
    if (reports != 2 * LOST_REPORTED)
      tb_fail($sformatf("ERR_LOG1 counted %0d reports for %0d retired packets", reports, LOST_REPORTED));
    env.model.ecc_double_at[lost_dest] += LOST_REPORTED;
    lost_recover(0);
    report_traffic("state_fenced_report");
  endtask

  // a word whose write-back waits, damaged in its other copy

`ifdef PHK_UNIT_PROBES
  import "DPI-C" function void phk_state_poke_arm(input string where, input int first_copy, input int flip_a,
                                                  input int flip_b);
  import "DPI-C" function int phk_state_poke_result(output longint pending_reads, output longint word_reads);
`endif

  // Table 0 in the acknowledgement RAM of the source. The first packet of the flow names the
  // word, the second (sent ordered right behind it) writes it last, and one copy is then
  // damaged in place. The acknowledgement of the first packet finds it while one-flit heads of
  // other flows write the RAM in every cycle, so the write-back waits, and the other copy is
  // damaged then. The acknowledgement of the second packet reads the word while the write-back
  // still waits. The word has a good value, so the flow must not be fenced.
  task automatic test_state_writeback_lost();
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned first_copy;
    int flip_a;
    int flip_b;
    int stage;
    longint pending_reads;
    longint word_reads;
    logic [31:0] count;
    phk_tb_frame flow[$];
    phk_tb_frame frame;

    for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
    wait_cycles(1000);
    clear_all_counters();
    clear_errors();
    src = $urandom_range(env.nodes - 1);
    dest = src % MESH_X == MESH_X - 1 ? src - 1 : src + 1;
    cls = $urandom_range(NUM_CLASSES - 1);
    first_copy = $urandom_range(1);
    flip_a = $urandom_range(state_code_width(STATE_SENT_ACK) - 1);
    do flip_b = $urandom_range(state_code_width(STATE_SENT_ACK) - 1); while (flip_b == flip_a);
    $display("flow %0d -> %0d class %0d, copy %0d then copy %0d of its table 0 word, bits %0d %0d", src, dest, cls,
             first_copy, 1 - first_copy, flip_a, flip_b);

`ifdef PHK_UNIT_PROBES
    phk_state_poke_arm({state_unit_path(STATE_SENT_ACK, src), "."}, first_copy, flip_a, flip_b);
`else
    tb_fail("this bench is built without the state probe");
`endif
    flow.push_back(env.generators[src].make_directed(src, dest, cls, 8, KEEP_W));
    flow.push_back(env.generators[src].make_directed(src, dest, cls, $urandom_range(4, 1), KEEP_W));
    foreach (flow[i]) env.send(flow[i]);
    for (int d = 0; d < env.nodes; d++)
      for (int c = 0; c < NUM_CLASSES; c++)
        if (d != int'(dest) || c != int'(cls)) env.send(env.generators[src].make_directed(src, d, c, 1, KEEP_W));
    wait_traffic();
    drain(20000);

`ifdef PHK_UNIT_PROBES
    stage = phk_state_poke_result(pending_reads, word_reads);
`endif
    $display("stage %0d, %0d reads of the word after the second damage, %0d of them while its write-back waited",
             stage, word_reads, pending_reads);
    if (pending_reads == 0)
      tb_fail("no read of the word came while its write-back waited with both copies damaged, so the case was not exercised");

    // the flow keeps running
    for (int i = 0; i < 2; i++) begin
      frame = env.generators[src].make_directed(src, dest, cls, $urandom_range(8, 1), KEEP_W);
      flow.push_back(frame);
      env.send(frame);
      drain(20000);
    end
    foreach (flow[i])
      if (!flow[i].delivered) tb_fail($sformatf("%s of the flow was not delivered", flow[i].describe()));

    // one count for each damaged copy found
    env.model.ecc_double_at[src] += 2;
    env.model.kind(ERR_ECC_DOUBLE, 1);
    check_counters();
    lost_kinds(0, 0);
    expect_read(REG_ERR_LOG0, log_word(ERR_ECC_DOUBLE, src, ecc_detail(STATE_PLACE, 0)), "ERR_LOG0");
    apb_read(REG_ERR_LOG1, count);
    $display("ERR_LOG1 %0d", count);
    report_traffic("state_writeback_lost");
  endtask
