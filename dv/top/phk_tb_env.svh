class phk_tb_env;
  int unsigned mesh_x;
  int unsigned mesh_y;
  int unsigned nodes;
  longint now;
  bit in_reset;
  bit [RESET_STAGES:0] rst_n_seen;
  longint reset_release;
  longint reset_rise;
  int unsigned reset_low_edges;
  bit rst_n_next;
  int unsigned reset_left;

  phk_tb_model model;
  phk_tb_scoreboard scoreboard;
  phk_tb_generator generators[MAX_NODES];
  phk_tb_axis_driver drivers[MAX_NODES];
  phk_tb_axis_sink sinks[MAX_NODES];
  phk_tb_axis_monitor monitors[MAX_NODES];
  phk_tb_apb_driver apb;

  // continuous traffic
  longint auto_frames[MAX_NODES];
  int unsigned auto_depth;

  // watchdogs
  longint max_cycles;
  longint idle_limit;
  longint last_activity;
  longint source_bound;
  bit reset_strict;

  // dead sink bookkeeping
  int dead_port;
  longint dead_stall_cycles;
  bit dead_waiting;

  function new(int unsigned mesh_x, int unsigned mesh_y);
    this.mesh_x = mesh_x;
    this.mesh_y = mesh_y;
    nodes = mesh_x * mesh_y;
    now = 0;
    model = new(mesh_x, mesh_y);
    scoreboard = new(model);
    for (int unsigned p = 0; p < MAX_NODES; p++) begin
      generators[p] = new(nodes);
      drivers[p] = new(p);
      sinks[p] = new(p);
      monitors[p] = new(p);
      auto_frames[p] = 0;
    end
    apb = new();
    auto_depth = 2;
    max_cycles = 200000;
    idle_limit = 20000;
    source_bound = 0;
    reset_strict = 1;
    rst_n_next = 0;
    reset_left = 8;
    in_reset = 1;
    rst_n_seen = '0;
    reset_low_edges = 0;
    reset_rise = 0;
    dead_port = -1;
    last_activity = 0;
  endfunction

  // rst_n is driven low for exactly this many edges, from the next drive after this edge
  function void request_reset(int unsigned cycles);
    reset_left = cycles;
  endfunction

  function void send(phk_tb_frame frame);
    drivers[frame.src].pending.push_back(frame);
  endfunction

  function bit traffic_done();
    for (int unsigned p = 0; p < nodes; p++)
      if (drivers[p].busy() || auto_frames[p] != 0) return 0;
    return 1;
  endfunction

  function bit quiet();
    if (!traffic_done()) return 0;
    for (int unsigned p = 0; p < nodes; p++) if (monitors[p].current != null) return 0;
    return scoreboard.pending_good() == 0;
  endfunction

  // Reset as seen at the ports at this edge, which lasts until rst_n has been sampled high
  // at this edge and the RESET_STAGES before it. reset_release is the first edge after it,
  // at which a port can transfer again and the tile counters read 0, and reset_rise is the
  // first edge at which rst_n was sampled high.
  function void edge_begin(bit rst_n);
    bit was_in_reset;

    now++;
    scoreboard.settle_bounds(now);
    was_in_reset = in_reset;
    rst_n_seen = {rst_n_seen[RESET_STAGES-1:0], rst_n};
    in_reset = rst_n_seen != '1;
    if (!rst_n && !was_in_reset) begin
      scoreboard.flush();
      model.reset();
      for (int unsigned p = 0; p < MAX_NODES; p++) monitors[p].clear();
    end
    if (!rst_n) reset_low_edges = rst_n_seen[1] ? 1 : reset_low_edges + 1;
    if (rst_n && !rst_n_seen[1]) reset_rise = now;
    if (in_reset) last_activity = now;
    if (was_in_reset && !in_reset) reset_release = now;
    if (now > max_cycles) tb_fail($sformatf("global watchdog expired at cycle %0d", now));
  endfunction

  function void ingress_edge(int unsigned port, bit tvalid, bit tready);
    phk_tb_axis_driver driver;
    phk_tb_frame frame;
    int taken;

    driver = drivers[port];
    if (in_reset) begin
      if (tready && reset_strict)
        tb_fail($sformatf("port %0d asserted s_axis_tready during reset", port));
      return;
    end
    if (tvalid != driver.tvalid) tb_fail($sformatf("ingress pin %0d does not follow its driver (%0d %0d) at %0d", port, tvalid, driver.tvalid, now));
    frame = driver.current;
    if (driver.tvalid && frame.t_present < 0) frame.t_present = now;
    if (!tready) model.ready_low[port]++;
    if (source_bound > 0 && driver.tvalid && now - frame.t_present > source_bound)
      tb_fail($sformatf("port %0d could not send %s within %0d cycles", port, frame.describe(),
                        source_bound));

    taken = driver.accept(tready);
    if (taken < 0) return;
    last_activity = now;
    if (taken == 0) begin
      frame.t_first_in = now;
      scoreboard.expect_frame(frame, now);
    end
    if (driver.frame_ended()) frame.t_last_in = now;
  endfunction

  function void egress_edge(int unsigned port, bit tvalid, bit tready, logic [DATA_W-1:0] tdata,
                            logic [KEEP_W-1:0] tkeep, bit tlast, m_tuser_t tuser);
    phk_tb_observed seen;
    if (in_reset) begin
      if (tvalid && reset_strict)
        tb_fail($sformatf("port %0d asserted m_axis_tvalid during reset", port));
      return;
    end

    // closing-beat rule on the dead port
    if (int'(port) == dead_port) begin
      if (tvalid && !tready) begin
        dead_stall_cycles++;
        if (dead_stall_cycles == model.stall_limit) model.stall_events++;
      end else if (!tvalid) begin
        dead_stall_cycles = 0;
      end
      if (tvalid && tready) begin
        if (dead_waiting && dead_stall_cycles >= model.stall_limit) begin
          scoreboard.dead_port = dead_port;
          scoreboard.dead_held_last = tlast;
          scoreboard.dead_rule_armed = 1;
          dead_waiting = 0;
        end
        dead_stall_cycles = 0;
      end
    end

    seen = monitors[port].sample(now, tvalid, tready, tdata, tkeep, tlast, tuser);
    if (tvalid && tready) last_activity = now;
    if (seen != null) scoreboard.observe(seen, now);
  endfunction

  function void apb_edge(bit pready, logic [31:0] prdata, bit pslverr, bit irq);
    if (in_reset) begin
      if ((pready || pslverr || irq) && reset_strict)
        tb_fail("pready, pslverr or irq asserted during reset");
      return;
    end
    apb.sample(now, pready, prdata, pslverr);
  endfunction

  // next cycle's drive values
  function void edge_end();
    bit hold_reset;

    if (reset_left > 0) begin
      reset_left--;
      rst_n_next = 0;
    end else begin
      rst_n_next = 1;
    end
    // the drivers hold while the next edge is still one of reset
    hold_reset = !rst_n_next || rst_n_seen[RESET_STAGES-1:0] != '1;

    for (int unsigned p = 0; p < nodes; p++) begin
      while (!hold_reset && auto_frames[p] > 0 && drivers[p].pending.size() < auto_depth) begin
        drivers[p].pending.push_back(generators[p].make(p));
        auto_frames[p]--;
      end
      drivers[p].advance(hold_reset);
      sinks[p].advance();
    end
    apb.advance(now, hold_reset);

    if (now % 64 == 0) begin
      scoreboard.check_progress(now);
      if (!hold_reset && !quiet() && now - last_activity > idle_limit)
        tb_fail($sformatf("no transfer on any port for %0d cycles with traffic pending", idle_limit));
    end
  endfunction

  function void start_dead(int unsigned port);
    dead_port = port;
    dead_stall_cycles = 0;
    dead_waiting = 1;
    sinks[port].mode = SINK_DEAD;
    scoreboard.draining[port] = 0;
  endfunction
endclass
