  // one-beat packets cut by a port disable

  localparam int unsigned COUNT_FRAMES = 24;

  // One source sends 24 one-beat frames back to back to another port, whose sink is always
  // ready. PORT_ENABLE clears the port's bit 10 to 30 cycles after the first beat and sets it
  // again 30 to 70 cycles later. Every packet admitted must count once at the port, in
  // TX_PACKETS if the pins delivered it and in TX_DISCARDS if not, and a drop event may only
  // be raised for a packet that was not delivered.
  task automatic test_disable_count();
    int unsigned trials;
    int unsigned src;
    int unsigned dest;
    int unsigned cls;
    int unsigned cut_trials;
    int unsigned whole_trials;
    int unsigned none_trials;
    longint seen_frames;
    longint seen_beats;
    longint seen_errors;
    longint start;
    longint write_end;
    longint not_delivered;
    logic [31:0] value[NUM_COUNTERS];
    logic [31:0] rx_packets;
    logic [31:0] rx_drops;
    logic [31:0] modes;
    logic [31:0] reports;
    logic [31:0] status;
    bit enable[MAX_NODES];
    phk_tb_frame frames[$];
    logic [31:0] retire_kinds;
    logic [31:0] allowed_kinds;

    if (!$value$plusargs("trials=%d", trials)) trials = 80;
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.drivers[p].idle_pct = 0;
      env.sinks[p].mode = SINK_ALWAYS;
    end
    env.model.drain_interval = 1;
    env.model.discard_seen = 1;
    retire_kinds = (32'(1) << ERR_PORT_DISABLED) | (32'(1) << ERR_EGRESS_DROP);
    allowed_kinds = retire_kinds | (32'(1) << ERR_DEST_DISABLED);
    cut_trials = 0;
    whole_trials = 0;
    none_trials = 0;

    for (int trial = 0; trial < int'(trials); trial++) begin
      src = $urandom_range(NODES - 1);
      dest = $urandom_range(NODES - 2);
      if (dest >= src) dest++;
      cls = $urandom_range(NUM_CLASSES - 1);

      // counters and the error log from zero
      apb_write(REG_CTRL, 32'h2);
      clear_errors();
      seen_frames = env.monitors[dest].frames;
      seen_beats = env.monitors[dest].beats;
      seen_errors = env.model.seen_error_frames[dest];

      env.scoreboard.free_dest[dest] = 1;
      frames.delete();
      for (int i = 0; i < COUNT_FRAMES; i++) begin
        frames.push_back(env.generators[src].make_directed(src, dest, cls, 1, $urandom_range(KEEP_W, 1)));
        env.send(frames[i]);
      end
      start = env.now;
      while (frames[0].t_first_in < 0) begin
        @(posedge clk);
        if (env.now - start > 1000) tb_fail("the first frame was not accepted");
      end

      // disable, then enable again
      wait_cycles($urandom_range(30, 10));
      foreach (enable[n]) enable[n] = env.model.port_enable[n];
      enable[dest] = 0;
      live_port_write(enable, write_end);
      wait_cycles($urandom_range(70, 30));
      enable[dest] = 1;
      live_port_write(enable, write_end);

      // idle long enough for exact counters, and for the port to leave discard
      start = env.now;
      while (!env.quiet()) begin
        @(posedge clk);
        if (env.now - start > 20000) tb_fail("trial traffic did not drain");
      end
      wait_cycles(100);
      env.scoreboard.final_check();
      env.scoreboard.free_dest[dest] = 0;
      env.model.enable_write[dest] = null;

      for (int i = 0; i < NUM_COUNTERS; i++) read_counter(src, i, value[i]);
      rx_packets = value[CNT_RX_PACKETS];
      rx_drops = value[CNT_RX_DROPS];
      modes = sent_packets(value);
      check_admission(src, value, 0);
      for (int i = 0; i < NUM_COUNTERS; i++) read_counter(dest, i, value[i]);
      apb_read(REG_ERR_LOG1, reports);
      apb_read(REG_IRQ_STATUS, status);
      seen_frames = env.monitors[dest].frames - seen_frames;
      seen_beats = env.monitors[dest].beats - seen_beats;
      seen_errors = env.model.seen_error_frames[dest] - seen_errors;
      not_delivered = longint'(rx_packets) - seen_frames;
      $display("trial %0d: %0d -> %0d class %0d, %0d admitted, %0d dropped at the ingress, %0d delivered, TX_PACKETS %0d TX_DISCARDS %0d, %0d reports, IRQ_STATUS %05h",
               trial, src, dest, cls, rx_packets, rx_drops, seen_frames, value[CNT_TX_PACKETS],
               value[CNT_TX_DISCARDS], reports, status[16:0]);

      if (rx_packets + rx_drops != COUNT_FRAMES || modes != rx_packets)
        tb_fail($sformatf("trial %0d: RX_PACKETS %0d, RX_DROPS %0d and %0d sent ordered or open for %0d frames", trial,
                          rx_packets, rx_drops, modes, COUNT_FRAMES));
      if (seen_errors != 0)
        tb_fail($sformatf("trial %0d: %0d one-beat packets ended with a closing beat at port %0d", trial, seen_errors, dest));
      if (value[CNT_TX_PACKETS] + value[CNT_TX_DISCARDS] != rx_packets)
        tb_fail($sformatf("trial %0d: TX_PACKETS %0d + TX_DISCARDS %0d at port %0d, %0d packets sent to it", trial,
                          value[CNT_TX_PACKETS], value[CNT_TX_DISCARDS], dest, rx_packets));
      if (value[CNT_TX_PACKETS] != seen_frames || value[CNT_TX_FLITS] != seen_beats || value[CNT_TX_ERROR_PACKETS] != 0)
        tb_fail($sformatf("trial %0d: TX_PACKETS %0d TX_FLITS %0d TX_ERROR_PACKETS %0d at port %0d, %0d frames of %0d beats seen",
                          trial, value[CNT_TX_PACKETS], value[CNT_TX_FLITS], value[CNT_TX_ERROR_PACKETS], dest,
                          seen_frames, seen_beats));

      // Each drop at the ingress and each retirement is one event, and reports merge events of
      // one kind at one node in one cycle, so the reports cannot outnumber them.
      if ((status & ~allowed_kinds) != 0)
        tb_fail($sformatf("trial %0d: IRQ_STATUS %05h has a kind other than DEST_DISABLED, PORT_DISABLED and EGRESS_DROP",
                          trial, status[16:0]));
      if (((status & retire_kinds) != 0) != (not_delivered > 0))
        tb_fail($sformatf("trial %0d: IRQ_STATUS %05h with %0d packets not delivered", trial, status[16:0], not_delivered));
      if (status[ERR_DEST_DISABLED] != (rx_drops > 0))
        tb_fail($sformatf("trial %0d: IRQ_STATUS %05h with %0d frames dropped at the ingress", trial, status[16:0], rx_drops));
      if (longint'(reports) > longint'(rx_drops) + not_delivered)
        tb_fail($sformatf("trial %0d: %0d error reports for %0d ingress drops and %0d packets not delivered", trial,
                          reports, rx_drops, not_delivered));

      if (seen_frames > 0 && not_delivered > 0) cut_trials++;
      else if (not_delivered == 0) whole_trials++;
      else none_trials++;
    end
    $display("%0d trials: %0d with packets delivered and discarded, %0d all delivered, %0d none delivered", trials,
             cut_trials, whole_trials, none_trials);
    if (cut_trials < trials / 4) tb_fail("the disable met the stream in fewer than a quarter of the trials");
    env.model.clear_tallies();
    env.model.clear_kinds();
  endtask
