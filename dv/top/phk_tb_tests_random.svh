  // long random runs

  function automatic logic [15:0] ingress_detail(phk_tb_frame frame, err_kind_e kind);
    case (kind)
      ERR_LEN_RANGE: return 16'(frame.tuser.length);
      ERR_SHORT_FRAME, ERR_LONG_FRAME, ERR_KEEP_HOLE, ERR_GAP: return 16'(frame.bad_beat);
      default: return 16'(frame.tuser[10:0]);
    endcase
  endfunction

  function automatic logic [31:0] ingress_record(phk_tb_frame frame);
    err_kind_e kind;
    kind = frame.outcome == OUTCOME_DROP ? frame.drop_kind : env.model.body_kind(frame.fault);
    return log_word(kind, frame.src, ingress_detail(frame, kind));
  endfunction

  function automatic void raise_deadline(phk_tb_frame frame);
    longint limit;
    limit = frame.t_first_in + env.model.progress_bound(frame, frame.ahead);
    if (limit > frame.deadline) frame.deadline = limit;
  endfunction

  // Arbitration settings change under traffic. A packet in flight at the change keeps the
  // larger of its bounds under the old and the new settings, because it sees both.
  task automatic write_config_live(logic [APB_ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned old_weight[NUM_CLASSES];
    int unsigned new_weight[NUM_CLASSES];
    int unsigned old_rate;
    int unsigned old_burst;
    int unsigned new_rate;
    int unsigned new_burst;
    longint start;
    phk_tb_frame early[$];

    foreach (old_weight[c]) old_weight[c] = env.model.weight[c];
    old_rate = env.model.c0_rate;
    old_burst = env.model.c0_burst;
    start = env.now;
    apb_write(addr, data);
    live_wait(10);
    foreach (env.scoreboard.watched[i]) begin
      raise_deadline(env.scoreboard.watched[i]);
      if (env.scoreboard.watched[i].t_first_in >= start) early.push_back(env.scoreboard.watched[i]);
    end
    live_wait(130);

    // packets accepted just after the write can still see the old settings
    foreach (new_weight[c]) new_weight[c] = env.model.weight[c];
    new_rate = env.model.c0_rate;
    new_burst = env.model.c0_burst;
    foreach (old_weight[c]) env.model.weight[c] = old_weight[c];
    env.model.c0_rate = old_rate;
    env.model.c0_burst = old_burst;
    foreach (early[i]) raise_deadline(early[i]);
    foreach (new_weight[c]) env.model.weight[c] = new_weight[c];
    env.model.c0_rate = new_rate;
    env.model.c0_burst = new_burst;
  endtask

  task automatic write_weights_live(logic [31:0] weights);
    write_config_live(REG_CLASS_WEIGHT, weights);
  endtask

  function automatic logic [31:0] random_weights();
    logic [31:0] weights;
    for (int c = 0; c < NUM_CLASSES; c++) weights[8*c+:8] = 8'($urandom_range(8, 1));
    return weights;
  endfunction

  // configuration changes under traffic

  bit live_on;
  int live_port;
  longint live_enable_at;
  longint live_enable_end[MAX_NODES];
  longint live_close_at[MAX_NODES];
  longint live_favour_until[MAX_NODES];
  int unsigned live_periods[MAX_NODES];
  longint live_first_disable;
  longint live_in_flight;
  longint live_discards_before;
  longint live_error_packets_before;

  function automatic void live_reset();
    live_port = -1;
    live_first_disable = -1;
    foreach (live_enable_end[n]) begin
      live_enable_end[n] = -1;
      live_close_at[n] = -1;
      live_favour_until[n] = -1;
      live_periods[n] = 0;
    end
  endfunction

  // After an enable write the port leaves discard once nothing is presented and the frame
  // cut at entry has ended, which the pins show, and once its ready queue is empty, which they
  // do not. Frames to it stay free for LIVE_SETTLE cycles past the first idle cycle.
  localparam int unsigned LIVE_SETTLE = 64;

  function automatic void live_tick();
    if (!live_on) return;
    for (int p = 0; p < env.nodes; p++) begin
      if (live_enable_end[p] >= 0) begin
        if (live_close_at[p] < 0 && env.now > live_enable_end[p] + env.model.config_delay
            && !m_axis_tvalid[p] && env.monitors[p].current == null)
          live_close_at[p] = env.now + LIVE_SETTLE;
        if (live_close_at[p] >= 0 && env.now >= live_close_at[p]) begin
          env.scoreboard.free_dest[p] = 0;
          live_enable_end[p] = -1;
          live_close_at[p] = -1;
        end
      end
      if (live_favour_until[p] >= 0 && env.now >= live_favour_until[p]) begin
        for (int s = 0; s < env.nodes; s++) env.generators[s].favour_dest = -1;
        live_favour_until[p] = -1;
      end
    end
  endfunction

  task automatic live_wait(int unsigned cycles);
    repeat (cycles) begin
      @(posedge clk);
      live_tick();
    end
  endtask

  // enable write, with its changed ports given to the model first
  task automatic live_port_write(bit enable[MAX_NODES], output longint write_end);
    logic [63:0] bits;
    phk_tb_apb_request request;
    bits = '0;
    for (int p = 0; p < env.nodes; p++) bits[p] = enable[p];
    for (int half = 0; half < 2; half++) begin
      if (half == 1 && NODES <= 32) break;
      request = new(1, half == 0 ? REG_PORT_ENABLE_LO : REG_PORT_ENABLE_HI, bits[32*half+:32]);
      request.t_start = -1;
      for (int p = 32 * half; p < 32 * half + 32 && p < env.nodes; p++) begin
        if (env.model.port_enable[p] == enable[p]) continue;
        env.model.enable_before[p] = env.model.port_enable[p];
        env.model.port_enable[p] = enable[p];
        env.model.enable_write[p] = request;
      end
      apb_access(request);
      if (request.slverr || apb_waits(request) != 0)
        tb_fail($sformatf("port enable write answered with PSLVERR %0d after %0d wait states",
                          request.slverr, apb_waits(request)));
      write_end = request.t_end;
    end
  endtask

  // traffic turns towards the port before and while it is disabled
  task automatic live_disable(int unsigned port);
    bit enable[MAX_NODES];
    longint write_end;
    longint unresolved;
    for (int s = 0; s < env.nodes; s++) begin
      env.generators[s].favour_dest = port;
      env.generators[s].favour_pct = 30;
    end
    foreach (live_favour_until[n]) live_favour_until[n] = -1;
    live_wait($urandom_range(600, 200));

    env.scoreboard.free_dest[port] = 1;
    env.model.discard_seen = 1;
    unresolved = 0;
    for (int s = 0; s < env.nodes; s++)
      for (int c = 0; c < NUM_CLASSES; c++)
        unresolved += env.scoreboard.flows[env.scoreboard.key(s, port, c)].size();
    env.scoreboard.release_port(port);
    foreach (enable[n]) enable[n] = env.model.port_enable[n];
    enable[port] = 0;
    live_port_write(enable, write_end);
    live_in_flight += unresolved;
    live_periods[port]++;
    if (live_first_disable < 0) live_first_disable = write_end;
    live_port = port;
    live_enable_at = env.now + $urandom_range(2500, 600);
    $display("port %0d disabled under traffic at cycle %0d with %0d frames to it unresolved", port,
             write_end, unresolved);
  endtask

  task automatic live_enable();
    bit enable[MAX_NODES];
    longint write_end;
    foreach (enable[n]) enable[n] = env.model.port_enable[n];
    enable[live_port] = 1;
    live_port_write(enable, write_end);
    live_enable_end[live_port] = write_end;
    live_close_at[live_port] = -1;
    live_favour_until[live_port] = env.now + $urandom_range(600, 100);
    $display("port %0d enabled under traffic at cycle %0d", live_port, write_end);
    live_port = -1;
  endtask

  task automatic live_setting(int unsigned phase, logic [APB_ADDR_W-1:0] addr, logic [31:0] data, string name);
    $display("phase %0d: %s %0h at cycle %0d", phase, name, data, env.now);
    write_config_live(addr, data);
  endtask

  // one change every few hundred cycles while the sources send
  task automatic live_changes(int unsigned phase);
    int unsigned candidate;
    int unsigned tries;
    logic [31:0] ctrl;
    while (!env.traffic_done()) begin
      for (int i = $urandom_range(400, 100); i > 0 && !env.traffic_done(); i--) live_wait(1);
      if (env.traffic_done()) break;
      if (live_port >= 0 && env.now >= live_enable_at) begin
        live_enable();
        continue;
      end
      case ($urandom_range(5))
        0, 1: begin
          if (live_port >= 0) continue;
          tries = 0;
          do begin
            candidate = $urandom_range(env.nodes - 1);
            tries++;
          end while ((!env.model.port_enable[candidate] || live_enable_end[candidate] >= 0) && tries < 100);
          if (env.model.port_enable[candidate] && live_enable_end[candidate] < 0) live_disable(candidate);
        end
        2: begin
          ctrl = '0;
          ctrl[CTRL_XY_ONLY] = !env.model.xy_only;
          apb_write(REG_CTRL, ctrl);
          $display("phase %0d: xy_only %0d at cycle %0d", phase, ctrl[CTRL_XY_ONLY], env.now);
        end
        3: live_setting(phase, REG_CLASS_WEIGHT, random_weights(), "class weights");
        4: live_setting(phase, REG_C0_RATE, $urandom_range(128, 8), "C0_RATE");
        default: live_setting(phase, REG_C0_BURST, $urandom_range(256, 4), "C0_BURST");
      endcase
    end
    if (live_port >= 0) live_enable();
  endtask

  // after the drain every free window has closed
  function automatic void live_phase_end();
    for (int p = 0; p < env.nodes; p++) begin
      if (live_enable_end[p] >= 0) env.scoreboard.free_dest[p] = 0;
      live_enable_end[p] = -1;
      live_close_at[p] = -1;
      live_favour_until[p] = -1;
      env.model.enable_write[p] = null;
      env.generators[p].favour_dest = -1;
    end
  endfunction

  // counters after a phase with live changes
  task automatic check_live_counters(bit faults, output longint discards, output longint error_packets);
    logic [31:0] value[NUM_COUNTERS];
    longint rx_total;
    longint tx_total;
    longint extra;
    longint retired;
    phk_tb_model model;
    model = env.model;
    rx_total = 0;
    tx_total = 0;
    discards = 0;
    error_packets = 0;
    wait_cycles(80);
    for (int n = 0; n < env.nodes; n++) begin
      for (int i = 0; i < NUM_COUNTERS; i++) read_counter(n, i, value[i]);
      rx_total += value[CNT_RX_PACKETS];
      tx_total += value[CNT_TX_PACKETS];
      discards += value[CNT_TX_DISCARDS];
      error_packets += value[CNT_TX_ERROR_PACKETS];

      // source side
      check_admission(n, value, model.fenced_drops[n]);
      if (value[CNT_RX_PACKETS] + value[CNT_RX_DROPS] != model.frames_taken[n])
        tb_fail($sformatf("node %0d: RX_PACKETS %0d + RX_DROPS %0d, %0d frames taken", n,
                          value[CNT_RX_PACKETS], value[CNT_RX_DROPS], model.frames_taken[n]));
      extra = longint'(value[CNT_RX_DROPS]) + value[CNT_RX_ERROR_TAILS] - model.drops_fixed[n] - model.body_faults[n];
      if (value[CNT_RX_DROPS] < model.drops_fixed[n] || extra < model.lost_ingress_from[n]
          || extra > model.lost_either_from[n])
        tb_fail($sformatf("node %0d: RX_DROPS %0d RX_ERROR_TAILS %0d, expected %0d drops, %0d body errors and %0d to %0d frames dropped at an enable write",
                          n, value[CNT_RX_DROPS], value[CNT_RX_ERROR_TAILS], model.drops_fixed[n],
                          model.body_faults[n], model.lost_ingress_from[n], model.lost_either_from[n]));
      if (value[CNT_RX_FLITS] < model.good_flits_in[n]
          || value[CNT_RX_FLITS] > model.good_flits_in[n] + model.free_flits_in[n])
        tb_fail($sformatf("node %0d: RX_FLITS %0d outside %0d..%0d", n, value[CNT_RX_FLITS],
                          model.good_flits_in[n], model.good_flits_in[n] + model.free_flits_in[n]));
      if (value[CNT_ECC_CORRECTED] != 0 || value[CNT_ECC_UNCORRECTED] != 0 || value[CNT_HDR_REPAIRS] != 0)
        tb_fail($sformatf("node %0d: ECC_CORRECTED %0d ECC_UNCORRECTED %0d HDR_REPAIRS %0d without a fault",
                          n, value[CNT_ECC_CORRECTED], value[CNT_ECC_UNCORRECTED], value[CNT_HDR_REPAIRS]));

      // destination side, where TX_FLITS leaves out closing beats
      retired = longint'(value[CNT_TX_PACKETS]) + value[CNT_TX_DISCARDS] - model.seen_frames[n];
      if (value[CNT_TX_PACKETS] - value[CNT_TX_ERROR_PACKETS] != model.seen_frames[n] - model.seen_error_frames[n]
          || longint'(value[CNT_TX_FLITS]) + model.seen_error_frames[n] - value[CNT_TX_ERROR_PACKETS] != model.seen_beats[n]
          || value[CNT_TX_ERROR_PACKETS] > model.seen_error_frames[n]
          || (!faults && value[CNT_TX_ERROR_PACKETS] != 0))
        tb_fail($sformatf("node %0d: TX_PACKETS %0d TX_FLITS %0d TX_ERROR_PACKETS %0d, seen %0d frames %0d beats %0d error-marked",
                          n, value[CNT_TX_PACKETS], value[CNT_TX_FLITS], value[CNT_TX_ERROR_PACKETS],
                          model.seen_frames[n], model.seen_beats[n], model.seen_error_frames[n]));
      if (retired < model.lost_admitted_to[n] || retired > model.lost_egress_to[n])
        tb_fail($sformatf("node %0d: TX_DISCARDS %0d leaves %0d retired, expected %0d to %0d", n,
                          value[CNT_TX_DISCARDS], retired, model.lost_admitted_to[n], model.lost_egress_to[n]));
      if (value[CNT_STALL_EVENTS] != 0)
        tb_fail($sformatf("node %0d counted %0d stall events", n, value[CNT_STALL_EVENTS]));
    end
    if (rx_total != tx_total + discards)
      tb_fail($sformatf("RX_PACKETS total %0d, TX_PACKETS %0d + TX_DISCARDS %0d", rx_total, tx_total, discards));
    $display("counters: %0d packets in, %0d delivered, %0d discarded", rx_total, tx_total, discards);
  endtask

  // status bits after a phase with live changes
  task automatic check_live_kinds(bit faults, longint discards, longint error_packets);
    logic [31:0] status;
    bit toggled;
    toggled = 0;
    for (int p = 0; p < env.nodes; p++) if (live_periods[p] != 0) toggled = 1;
    if (toggled) begin
      env.model.kind(ERR_PORT_DISABLED, 0);
      env.model.kind(ERR_EGRESS_DROP, 0);
    end
    if (!faults) begin
      env.model.kind_may[ERR_ERROR_DELIVERY] = 0;
      env.model.kind_must[ERR_ERROR_DELIVERY] = 0;
    end else if (error_packets > live_error_packets_before) begin
      env.model.kind(ERR_ERROR_DELIVERY, 1);
    end
    check_kinds();
    apb_read(REG_IRQ_STATUS, status);
    if (discards > live_discards_before && !status[ERR_PORT_DISABLED] && !status[ERR_EGRESS_DROP])
      tb_fail($sformatf("%0d packets retired without a PORT_DISABLED or EGRESS_DROP event (IRQ_STATUS %05h)",
                        discards - live_discards_before, status));
  endtask

  function automatic logic [31:0] live_record(phk_tb_frame frame, err_kind_e kind);
    return log_word(kind, frame.src, ingress_detail(frame, kind));
  endfunction

  // error log after a phase with live changes
  task automatic check_live_log(string label, longint discards);
    phk_tb_frame frame;
    phk_tb_frame possible[$];
    phk_tb_frame certain[$];
    phk_tb_frame cut[$];
    longint first_end;
    longint low;
    longint high;
    logic [31:0] first;
    logic [31:0] count;
    logic [NUM_ERR_KINDS-1:0] heads;
    bit found;
    bit known;

    first_end = -1;
    low = 0;
    high = discards - live_discards_before;
    for (int p = 0; p < env.nodes; p++) begin
      foreach (env.generators[p].made[i]) begin
        frame = env.generators[p].made[i];
        if (frame.t_first_in < 0) tb_fail($sformatf("%s was made but never sent", frame.describe()));
        known = env.model.first_kinds.exists(env.model.frame_key(frame));
        if (known) begin
          low += env.model.reports_low[env.model.frame_key(frame)];
          high += env.model.reports_high[env.model.frame_key(frame)] + 1;
          possible.push_back(frame);
        end else if (frame.outcome == OUTCOME_DROP || frame.body_fault()) begin
          low += $countones(frame.ingress_kinds);
          high += $countones(frame.ingress_kinds) + (frame.outcome != OUTCOME_DROP);
        end
        if (frame.outcome == OUTCOME_DROP || frame.body_fault()) begin
          certain.push_back(frame);
          if (first_end < 0 || frame.t_last_in < first_end) first_end = frame.t_last_in;
        end
        if (frame.outcome != OUTCOME_DROP && live_periods[frame.dest] != 0
            && (!frame.delivered || env.scoreboard.was_marked(frame)))
          cut.push_back(frame);
      end
    end

    apb_read(REG_ERR_LOG0, first);
    apb_read(REG_ERR_LOG1, count);
    if (count < low || count > high)
      tb_fail($sformatf("%s: ERR_LOG1 is %0d, expected %0d to %0d", label, count, low, high));
    found = first == 0 && certain.size() == 0 && cut.size() == 0;
    foreach (certain[i])
      if (certain[i].t_first_in <= first_end + 64 && !env.model.first_kinds.exists(env.model.frame_key(certain[i]))
          && ingress_record(certain[i]) == first)
        found = 1;
    foreach (possible[i]) begin
      heads = env.model.first_kinds[env.model.frame_key(possible[i])];
      if (first_end >= 0 && possible[i].t_first_in > first_end + 64) continue;
      for (int k = 0; k < NUM_ERR_KINDS; k++)
        if (heads[k] && live_record(possible[i], err_kind_e'(k)) == first) found = 1;
    end
    if (live_first_disable >= 0 && (first_end < 0 || live_first_disable <= first_end + 64))
      foreach (cut[i])
        if (first[31:4] == log_word(ERR_PORT_DISABLED, cut[i].dest, {8'(cut[i].src), 4'(cut[i].cls), 4'h0})
                               >> 4
            || first[31:4] == log_word(ERR_EGRESS_DROP, cut[i].dest, {8'(cut[i].src), 4'(cut[i].cls), 4'h0})
                                  >> 4)
          found = 1;
    if (!found)
      tb_fail($sformatf("%s: ERR_LOG0 %08h matches none of the first errors (earliest end at cycle %0d, first disable at %0d)",
                        label, first, first_end, live_first_disable));
    $display("%s: %0d erroring frames, %0d that met an enable write, %0d retired or cut at toggled ports, ERR_LOG0 %08h, ERR_LOG1 %0d",
             label, certain.size(), possible.size(), cut.size(), first, count);
  endtask

  // Packets of a flow are appended in sequence, so those retired in one discard period are
  // consecutive and a flow to a toggled port has at most one run of them per period. Frames
  // that may have been dropped whole take no sequence number and are left out.
  task automatic check_live_runs(output longint whole, output longint cut, output longint retired);
    phk_tb_frame frame;
    string pattern;
    int unsigned runs;
    bit previous;
    whole = 0;
    cut = 0;
    retired = 0;
    for (int d = 0; d < env.nodes; d++) begin
      if (live_periods[d] == 0) continue;
      for (int src = 0; src < env.nodes; src++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          pattern = "";
          runs = 0;
          previous = 0;
          foreach (env.generators[src].made[i]) begin
            frame = env.generators[src].made[i];
            if (frame.dest != d || frame.cls != cls || frame.outcome == OUTCOME_DROP) continue;
            if (!frame.resolved) tb_fail($sformatf("%s was never resolved", frame.describe()));
            if (frame.delivered && !env.scoreboard.was_marked(frame)) begin
              whole++;
              pattern = {pattern, "D"};
              previous = 0;
              continue;
            end
            if (env.model.either_id.exists(env.model.frame_key(frame)) || frame.body_fault()) begin
              pattern = {pattern, "-"};
              continue;
            end
            if (frame.delivered) cut++;
            else retired++;
            pattern = {pattern, frame.delivered ? "C" : "R"};
            if (!previous) runs++;
            previous = 1;
          end
          if (runs > live_periods[d])
            tb_fail($sformatf("flow %0d -> %0d class %0d: %0d runs of retired packets in %0d discard periods (%s)",
                              src, d, cls, runs, live_periods[d], pattern));
        end
      end
    end
  endtask

  // configuration and traffic profile of one phase, set while the fabric is idle
  task automatic random_phase_setup(int unsigned phase, int unsigned fault_permille, bit long_stalls);
    bit enable[MAX_NODES];
    int unsigned gap_limit;
    int unsigned interval;
    int unsigned stall_limit;
    logic [31:0] weights;
    logic [63:0] enables;

    foreach (enable[n]) enable[n] = n < env.nodes;
    weights = {4{WEIGHT_RESET}};
    gap_limit = GAP_LIMIT_RESET;
    if (phase > 0) begin
      weights = random_weights();
      gap_limit = $urandom_range(16, 3);
      for (int i = $urandom_range(2); i > 0; i--) enable[$urandom_range(env.nodes - 1)] = 0;
      apb_write(REG_C0_RATE, $urandom_range(128, 8));
      apb_write(REG_C0_BURST, $urandom_range(256, 4));
      apb_write(REG_CTRL, $urandom_range(1));
    end
    apb_write(REG_CLASS_WEIGHT, weights);
    apb_write(REG_GAP_LIMIT, gap_limit);
    set_port_enable(enable);
    wait_cycles(10);
    foreach (enable[n]) env.model.port_enable[n] = enable[n];

    // sinks, some with long stalls
    interval = 1;
    for (int p = 0; p < env.nodes; p++) begin
      env.sinks[p].mode = SINK_RANDOM;
      env.sinks[p].ready_pct = $urandom_range(100, 40);
      env.sinks[p].max_low = 2;
      env.sinks[p].stall_every = 0;
      if (long_stalls && $urandom_range(1) == 0) begin
        env.sinks[p].stall_every = $urandom_range(6000, 2000);
        env.sinks[p].stall_min = 50;
        env.sinks[p].stall_max = 500;
      end
      if (env.sinks[p].drain_interval() > interval) interval = env.sinks[p].drain_interval();
    end

    // a gap fault holds the next beat back by up to the gap limit plus 9 cycles
    if (fault_permille > 0 && gap_limit + 10 > interval) interval = gap_limit + 10;
    if (interval < 2) interval = 2;
    env.model.drain_interval = interval;

    // the progress bound needs STALL_LIMIT of at least 1088 drain intervals
    stall_limit = 1088 * interval + $urandom_range(4000);
    if ($urandom_range(3) == 0) stall_limit = 1088 * interval;
    apb_write(REG_STALL_LIMIT, stall_limit);

    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].short_weighted = 1;
      env.generators[p].gap_limit = gap_limit;
      env.generators[p].gap_pct = 5;
      env.generators[p].max_gap = 2;
      env.generators[p].fault_permille = fault_permille;
      env.generators[p].keep_made = 1;
      env.generators[p].made.delete();
      env.drivers[p].idle_pct = $urandom_range(30);
      env.drivers[p].max_idle = 8;
    end

    enables = '0;
    for (int n = 0; n < env.nodes; n++) enables[n] = enable[n];
    $display("phase %0d at cycle %0d: weights %08h, gap limit %0d, stall limit %0d, drain interval %0d, enables %04h",
             phase, env.now, weights, gap_limit, stall_limit, interval, enables);
  endtask

  // every port gets a random share of the phase's frames
  function automatic void random_phase_load(int unsigned phase, int unsigned frames);
    int unsigned share[MAX_NODES];
    int unsigned total;
    int unsigned given;
    total = 0;
    given = 0;
    for (int p = 0; p < env.nodes; p++) begin
      share[p] = $urandom_range(3, 1);
      total += share[p];
    end
    for (int p = 0; p < env.nodes; p++) begin
      env.auto_frames[p] = frames * share[p] / total;
      given += frames * share[p] / total;
    end
    env.auto_frames[phase % env.nodes] += frames - given;
  endfunction

  // The first error captured must come from a frame that started before every erroring frame
  // had ended, allowing 64 cycles of report latency. ERR_LOG1 counts one report per kind of
  // each ingress error and at most one more per error-tailed packet at its egress.
  task automatic check_random_log(string label);
    phk_tb_frame errors[$];
    phk_tb_frame frame;
    longint first_end;
    logic [31:0] first;
    logic [31:0] count;
    int unsigned tails;
    int unsigned reports;
    bit found;

    first_end = -1;
    tails = 0;
    reports = 0;
    for (int p = 0; p < env.nodes; p++) begin
      foreach (env.generators[p].made[i]) begin
        frame = env.generators[p].made[i];
        if (frame.t_first_in < 0) tb_fail($sformatf("%s was made but never sent", frame.describe()));
        if (frame.outcome != OUTCOME_DROP && !frame.body_fault()) continue;
        errors.push_back(frame);
        reports += $countones(frame.ingress_kinds);
        if (frame.outcome != OUTCOME_DROP) tails++;
        if (first_end < 0 || frame.t_last_in < first_end) first_end = frame.t_last_in;
      end
    end

    apb_read(REG_ERR_LOG0, first);
    apb_read(REG_ERR_LOG1, count);
    if (count < reports || count > reports + tails)
      tb_fail($sformatf("%s: ERR_LOG1 is %0d, expected %0d to %0d", label, count, reports,
                        reports + tails));
    if (errors.size() == 0) begin
      if (first != 0) tb_fail($sformatf("%s: ERR_LOG0 %08h without any error", label, first));
      return;
    end
    found = 0;
    foreach (errors[i])
      if (errors[i].t_first_in <= first_end + 64 && ingress_record(errors[i]) == first) found = 1;
    if (!found)
      tb_fail($sformatf("%s: ERR_LOG0 %08h matches none of the first errors (earliest end at cycle %0d)",
                        label, first, first_end));
    $display("%s: %0d erroring frames, ERR_LOG0 %08h, ERR_LOG1 %0d", label, errors.size(), first, count);
  endtask

  task automatic test_random_long();
    int unsigned frames;
    int unsigned phases;
    int unsigned fault_permille;
    int unsigned min_admitted;
    int unsigned long_stalls;
    int unsigned modes;
    longint phase_start;
    longint frames_start;
    longint admitted;
    longint stalls;
    longint missing;
    longint discards;
    longint error_packets;
    longint whole;
    longint cut;
    longint retired;
    longint whole_total;
    longint cut_total;
    longint retired_total;
    int unsigned extra;
    int unsigned topped;
    bit changed;
    phk_tb_scoreboard board;

    if (!$value$plusargs("frames=%d", frames)) frames = 3400;
    if (!$value$plusargs("phases=%d", phases)) phases = 4;
    if (!$value$plusargs("fault_permille=%d", fault_permille)) fault_permille = 0;
    if (!$value$plusargs("min_admitted=%d", min_admitted)) min_admitted = 3000;
    if (!$value$plusargs("long_stalls=%d", long_stalls)) long_stalls = 1;
    if (!$value$plusargs("modes=%d", modes)) modes = 0;
    board = env.scoreboard;
    live_on = modes != 0;
    live_in_flight = 0;
    live_discards_before = 0;
    live_error_packets_before = 0;
    whole_total = 0;
    cut_total = 0;
    retired_total = 0;
    env.max_cycles = 64'd1 << 40;
    clear_errors();

    for (int phase = 0; phase < phases; phase++) begin
      random_phase_setup(phase, fault_permille, long_stalls != 0 && phase % 2 == 1);
      live_reset();
      phase_start = env.now;
      frames_start = board.frames_in;
      random_phase_load(phase, frames / phases);

      // weights and route mode change under traffic part way through
      changed = 0;
      topped = 0;
      forever begin
        if (live_on) live_changes(phase);
        while (!env.traffic_done()) begin
          @(posedge clk);
          if (!changed && board.frames_in - frames_start > frames / phases / 3) begin
            changed = 1;
            write_weights_live(random_weights());
            apb_write(REG_CTRL, $urandom_range(1));
            $display("phase %0d: weights changed under traffic at cycle %0d", phase, env.now);
          end
        end

        // The last phase tops up until enough frames were admitted, because the frames that
        // disabled ports drop vary with the seed. The top-up is capped at half the frame count,
        // so a run that admits too few still fails the size check.
        if (phase != phases - 1) break;
        missing = longint'(min_admitted) - (board.frames_in - board.frames_dropped_ingress);
        if (missing <= 0 || topped >= frames / 2) break;
        extra = int'(missing + missing / 2) + env.nodes;
        if (topped + extra > frames / 2) extra = frames / 2 - topped;
        topped += extra;
        $display("phase %0d: %0d frames short of %0d admitted at cycle %0d, %0d more loaded", phase,
                 missing, min_admitted, env.now, extra);
        random_phase_load(phase, extra);
      end

      // ready sinks for the drain, so no error-tailed packet is still in flight at the end
      for (int p = 0; p < env.nodes; p++) env.sinks[p].mode = SINK_ALWAYS;
      drain();
      stalls = 0;
      for (int p = 0; p < env.nodes; p++) stalls += env.sinks[p].stalls;
      $display("phase %0d: %0d frames in %0d cycles, %0d long sink stalls so far", phase,
               board.frames_in - frames_start, env.now - phase_start, stalls);
      report_traffic($sformatf("phase %0d", phase));
      if (live_on) begin
        live_phase_end();
        check_live_counters(fault_permille != 0, discards, error_packets);
        check_live_kinds(fault_permille != 0, discards, error_packets);
        check_live_log($sformatf("phase %0d", phase), discards);
        check_live_runs(whole, cut, retired);
        $display("phase %0d: frames to toggled ports that were free, %0d delivered whole, %0d cut, %0d retired",
                 phase, whole, cut, retired);
        whole_total += whole;
        cut_total += cut;
        retired_total += retired;
        live_discards_before = discards;
        live_error_packets_before = error_packets;
      end else begin
        check_counters();
        check_kinds();
        check_random_log($sformatf("phase %0d", phase));
      end
      clear_errors();
    end

    admitted = board.frames_in - board.frames_dropped_ingress;
    $display("random_long: %0d cycles simulated, %0d frames accepted (%0d of them topping up), %0d admitted, %0d delivered",
             env.now, board.frames_in, topped, admitted, board.frames_delivered);
    if (admitted < min_admitted)
      tb_fail($sformatf("only %0d frames admitted, below %0d", admitted, min_admitted));
    if (live_on) begin
      $display("random_long: %0d frames unresolved at a disable, %0d frames met an enable write, %0d delivered whole, %0d cut, %0d retired",
               live_in_flight, env.model.either.size(), whole_total, cut_total, retired_total);
      if (live_in_flight == 0) tb_fail("no frame was in flight to a port when it was disabled");
    end
  endtask

  // double-bit and single-bit errors in the egress reorder store and landing buffers

  function automatic string egress_ram(int unsigned node, bit landing);
    if (landing) return $sformatf("gen_node[%0d].u_node.u_egress.u_landing.u_payload_ram", node);
    return $sformatf("gen_node[%0d].u_node.u_egress.u_store", node);
  endfunction

  task automatic check_ecc_counters(longint corrected[MAX_NODES], longint uncorrected[MAX_NODES]);
    logic [31:0] value[NUM_COUNTERS];
    phk_tb_model model;
    model = env.model;
    wait_cycles(80);
    for (int n = 0; n < env.nodes; n++) begin
      for (int i = 0; i < NUM_COUNTERS; i++) read_counter(n, i, value[i]);
      if (value[CNT_ECC_CORRECTED] != corrected[n] || value[CNT_ECC_UNCORRECTED] != uncorrected[n]
          || value[CNT_HDR_REPAIRS] != 0)
        tb_fail($sformatf("node %0d: ECC_CORRECTED %0d ECC_UNCORRECTED %0d HDR_REPAIRS %0d, expected %0d %0d 0",
                          n, value[CNT_ECC_CORRECTED], value[CNT_ECC_UNCORRECTED], value[CNT_HDR_REPAIRS],
                          corrected[n], uncorrected[n]));
      if (value[CNT_RX_PACKETS] + value[CNT_RX_DROPS] != model.frames_taken[n] || value[CNT_RX_DROPS] != 0
          || value[CNT_RX_FLITS] != model.good_flits_in[n])
        tb_fail($sformatf("node %0d: RX_PACKETS %0d RX_DROPS %0d RX_FLITS %0d, expected %0d frames of %0d flits",
                          n, value[CNT_RX_PACKETS], value[CNT_RX_DROPS], value[CNT_RX_FLITS],
                          model.frames_taken[n], model.good_flits_in[n]));
      if (value[CNT_TX_PACKETS] != model.seen_frames[n] || value[CNT_TX_FLITS] != model.seen_beats[n]
          || value[CNT_TX_ERROR_PACKETS] != model.seen_error_frames[n] || value[CNT_TX_DISCARDS] != 0
          || value[CNT_STALL_EVENTS] != 0)
        tb_fail($sformatf("node %0d: TX_PACKETS %0d TX_FLITS %0d TX_ERROR_PACKETS %0d TX_DISCARDS %0d STALL_EVENTS %0d, seen %0d frames %0d beats %0d error frames",
                          n, value[CNT_TX_PACKETS], value[CNT_TX_FLITS], value[CNT_TX_ERROR_PACKETS],
                          value[CNT_TX_DISCARDS], value[CNT_STALL_EVENTS], model.seen_frames[n],
                          model.seen_beats[n], model.seen_error_frames[n]));
    end
  endtask

  // One fault per case. The sink of the destination stops for a while so that the flits go
  // through the store. For the landing case three 100-flit packets fill the in-order region
  // first, and the target has no earlier packet of its flow outstanding, so it is sent open
  // and waits in its landing buffer. In the store case a short lead packet goes ahead of it.
  task automatic ecc_case(bit landing, bit double_bit, int unsigned fill_wait,
                          ref longint corrected[MAX_NODES], ref longint uncorrected[MAX_NODES]);
    int unsigned dest;
    int unsigned src;
    int unsigned filler;
    int unsigned cls;
    int unsigned beat;
    int unsigned flip_a;
    int slot;
    int flip_b;
    longint start;
    longint errors_before;
    logic [31:0] first;
    logic [31:0] count;
    logic [15:0] detail;
    phk_tb_frame target;
    string where;

    dest = $urandom_range(env.nodes - 1);
    do src = $urandom_range(env.nodes - 1); while (src == dest);
    cls = $urandom_range(NUM_CLASSES - 1);
    errors_before = env.scoreboard.frames_error_delivered;

    env.sinks[dest].mode = SINK_DEAD;
    if (landing) begin
      filler = 0;
      for (int s = 0; s < env.nodes && filler < 3; s++) begin
        if (s == int'(dest) || s == int'(src)) continue;
        env.send(env.generators[s].make_directed(s, dest, (cls + 1) % NUM_CLASSES, 100, KEEP_W));
        filler++;
      end
      wait_cycles(fill_wait);
    end else begin
      env.send(env.generators[src].make_directed(src, dest, cls, $urandom_range(12, 1),
                                                 $urandom_range(KEEP_W, 1)));
    end
    target = env.generators[src].make_directed(src, dest, cls, 8, $urandom_range(KEEP_W, 1));
    // never the last beat, so the error is found before the delivery is reported
    beat = $urandom_range(6, 1);

    // two flips inside the payload data, or one anywhere in the coded payload
    flip_a = $urandom_range(DATA_W - 1);
    if (double_bit) begin
      do flip_b = $urandom_range(DATA_W - 1); while (flip_b == int'(flip_a));
    end else begin
      flip_a = $urandom_range(PAYLOAD_CODE_W - 1);
      flip_b = -1;
    end
    where = egress_ram(dest, landing);
    slot = phk_fault_pkg::phk_fault_add(where, 0, 64, target.data[beat][63:0], flip_a, flip_b);
    if (slot < 0) tb_fail("no free fault slot");
    env.send(target);

    // hold the sink until the fault has fired, within the drain interval of the test
    start = env.now;
    while (phk_fault_pkg::phk_fault_was_applied(slot) == 0 && env.now - start < 500) @(posedge clk);
    $display("%s %s error in %s, beat %0d bits %0d %0d of %s: applied %0d after %0d cycles",
             landing ? "landing" : "store", double_bit ? "double" : "single", where, beat, flip_a, flip_b,
             target.describe(), phk_fault_pkg::phk_fault_was_applied(slot), env.now - start);
    if (phk_fault_pkg::phk_fault_was_applied(slot) == 0) begin
      phk_fault_pkg::phk_fault_clear();
      tb_fail($sformatf("the fault in %s never fired while the sink was stopped", where));
    end
    if (target.t_first_in < 0) tb_fail("fault fired before the target frame was taken");
    if (double_bit) target.outcome = OUTCOME_ERROR_FREE;
    wait_cycles(20);
    env.sinks[dest].mode = SINK_ALWAYS;
    drain(50000);

    if (!target.delivered) tb_fail($sformatf("%s was not delivered", target.describe()));
    if (env.scoreboard.frames_error_delivered - errors_before != longint'(double_bit))
      tb_fail($sformatf("%0d frames delivered error-marked, expected %0d",
                        env.scoreboard.frames_error_delivered - errors_before, double_bit));

    // counters, status and the first error
    if (double_bit) uncorrected[dest]++;
    else corrected[dest]++;
    check_ecc_counters(corrected, uncorrected);
    env.model.kind(double_bit ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE, 1);
    check_kinds();
    apb_read(REG_ERR_LOG0, first);
    apb_read(REG_ERR_LOG1, count);
    detail = 16'((landing ? 5 : 6) << 3);
    if (first[31] != 1 || first[30:16] != {3'b000, 4'(double_bit ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE), 2'b00, 6'(dest)}
        || first[15:3] != detail[15:3])
      tb_fail($sformatf("ERR_LOG0 %08h, expected kind %0d node %0d place %0d", first,
                        double_bit ? ERR_ECC_DOUBLE : ERR_ECC_SINGLE, dest, landing ? 5 : 6));
    if (landing ? first[2:1] != 2'(cls) : first[2:0] != 0)
      tb_fail($sformatf("ERR_LOG0 %08h names VC %0d for class %0d", first, first[2:0], cls));
    if (count != (double_bit ? 2 : 1))
      tb_fail($sformatf("ERR_LOG1 %0d after one %s error", count, double_bit ? "double" : "single"));
    clear_errors();
  endtask

  task automatic test_ecc_egress();
    longint corrected[MAX_NODES];
    longint uncorrected[MAX_NODES];
    int unsigned rounds;
    int unsigned fill_wait;

    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("fill_wait=%d", fill_wait)) fill_wait = 400;
    foreach (corrected[n]) begin
      corrected[n] = 0;
      uncorrected[n] = 0;
    end
    // A stopped sink holds TREADY low for up to fill_wait + 520 cycles. The drain interval
    // is the largest that the 20-bit stall limit can cover.
    if (fill_wait > 440) tb_fail("fill_wait above 440 cycles leaves the drain interval");
    env.model.drain_interval = 963;
    apb_write(REG_STALL_LIMIT, 1088 * 963);
    for (int round = 0; round < rounds; round++)
      for (int kind = 0; kind < 4; kind++) ecc_case(kind[1], kind[0], fill_wait, corrected, uncorrected);
    report_traffic("ecc_egress");
  endtask

  // dead sink with several flows in flight

  function automatic bit listed(int unsigned list[$], int unsigned value);
    foreach (list[i]) if (list[i] == value) return 1;
    return 0;
  endfunction

  task automatic feed_flows(int unsigned sources[$], int unsigned port, int unsigned cycles,
                            ref phk_tb_frame sent[$]);
    int unsigned other;
    int unsigned cls;
    phk_tb_frame frame;
    repeat (cycles) begin
      @(posedge clk);
      foreach (sources[i]) begin
        if (env.drivers[sources[i]].pending.size() >= 2) continue;
        if ($urandom_range(9) < 7) begin
          cls = $urandom_range(1) == 0 ? i % NUM_CLASSES : (i + 2) % NUM_CLASSES;
          frame = env.generators[sources[i]].make_directed(sources[i], port, cls,
                                                           $urandom_range(9) == 0 ? MAX_FLITS : $urandom_range(24, 1),
                                                           $urandom_range(KEEP_W, 1));
          sent.push_back(frame);
        end else begin
          do other = $urandom_range(env.nodes - 1); while (other == port);
          frame = env.generators[sources[i]].make_directed(sources[i], other, $urandom_range(NUM_CLASSES - 1),
                                                           $urandom_range(24, 1), KEEP_W);
        end
        env.send(frame);
      end
    end
  endtask

  // Within one discard period the packets retired from a flow are consecutive. The port has
  // one discard period here, so the retired packets of every flow form at most one run.
  function automatic int unsigned check_retired_runs(int unsigned port, phk_tb_frame sent[$]);
    phk_tb_observed seen[$];
    phk_tb_frame frame;
    string pattern;
    int unsigned retired;
    int unsigned runs;
    int unsigned next;
    int unsigned total;
    bit lost;
    bit previous;

    total = 0;
    for (int src = 0; src < env.nodes; src++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        seen.delete();
        foreach (env.monitors[port].log[i])
          if (env.monitors[port].log[i].src() == src && env.monitors[port].log[i].cls() == cls)
            seen.push_back(env.monitors[port].log[i]);
        pattern = "";
        retired = 0;
        runs = 0;
        next = 0;
        previous = 0;
        foreach (sent[i]) begin
          frame = sent[i];
          if (frame.src != src || frame.cls != cls) continue;
          if (frame.t_first_in < 0) tb_fail($sformatf("%s was never sent", frame.describe()));
          lost = !frame.delivered;
          if (frame.delivered) begin
            if (next >= seen.size())
              tb_fail($sformatf("flow %0d -> %0d class %0d: more frames delivered than seen", src, port, cls));
            lost = seen[next].error();
            next++;
          end
          pattern = {pattern, lost ? "R" : "D"};
          if (lost) retired++;
          if (lost && !previous) runs++;
          previous = lost;
        end
        if (next != seen.size())
          tb_fail($sformatf("flow %0d -> %0d class %0d: %0d frames seen, %0d matched", src, port, cls,
                            seen.size(), next));
        if (pattern.len() == 0) continue;
        $display("flow %0d -> %0d class %0d: %s", src, port, cls, pattern);
        if (runs > 1)
          tb_fail($sformatf("flow %0d -> %0d class %0d retired packets in %0d separate runs in one discard period (%s)",
                            src, port, cls, runs, pattern));
        total += retired;
      end
    end
    return total;
  endfunction

  task automatic test_dead_flows();
    int unsigned port;
    int unsigned limit;
    int unsigned held_src;
    int unsigned held_cls;
    int unsigned retired;
    int unsigned whole;
    int unsigned sources[$];
    int unsigned candidate;
    longint start;
    logic [31:0] value[NUM_COUNTERS];
    logic [31:0] first;
    phk_tb_frame sent[$];

    limit = 1200;
    apb_write(REG_STALL_LIMIT, limit);
    port = $urandom_range(env.nodes - 1);
    while (sources.size() < 5) begin
      candidate = $urandom_range(env.nodes - 1);
      if (candidate != port && !listed(sources, candidate)) sources.push_back(candidate);
    end
    for (int p = 0; p < env.nodes; p++) begin
      env.generators[p].set_uniform();
      env.generators[p].max_flits = 40;
      env.generators[p].allowed_dest[port] = 0;
      env.drivers[p].idle_pct = 20;
      env.sinks[p].mode = SINK_ALWAYS;
      env.auto_frames[p] = p == int'(port) || listed(sources, p) ? 0 : 100000;
    end
    env.model.drain_interval = 1;
    env.source_bound = 3 * limit + 3000;
    env.monitors[port].keep_log = 1;
    env.monitors[port].log.delete();
    feed_flows(sources, port, 1500, sent);

    // stop the sink inside a frame
    start = env.now;
    while (!(m_axis_tvalid[port] && env.monitors[port].current != null)) begin
      feed_flows(sources, port, 1, sent);
      if (env.now - start > 20000) tb_fail("no frame started at the dead port");
    end
    held_src = env.monitors[port].current.src();
    held_cls = env.monitors[port].current.cls();
    env.model.discard_seen = 1;
    env.model.kind(ERR_STALL, 1);
    env.model.kind(ERR_EGRESS_DROP, 0);
    env.model.kind(ERR_ERROR_DELIVERY, 0);
    env.start_dead(port);
    env.scoreboard.release_port(port);
    env.scoreboard.free_dest[port] = 1;
    $display("sink %0d stopped at cycle %0d inside a frame from %0d class %0d, flows from %p", port,
             env.now, held_src, held_cls, sources);
    feed_flows(sources, port, 4 * limit, sent);

    // the sink drains again and the discard period ends
    env.sinks[port].mode = SINK_ALWAYS;
    start = env.now;
    while (!env.scoreboard.dead_rule_seen) begin
      feed_flows(sources, port, 1, sent);
      if (env.now - start > 5000) tb_fail("the held frame never ended after TREADY returned");
    end
    feed_flows(sources, port, 200, sent);
    env.scoreboard.free_dest[port] = 0;
    env.scoreboard.draining[port] = 1;
    env.dead_port = -1;
    feed_flows(sources, port, 2000, sent);

    for (int p = 0; p < env.nodes; p++) env.auto_frames[p] = 0;
    wait_traffic();
    drain();
    report_traffic("dead_flows");
    check_counters();
    check_kinds();

    // retired runs, and the counters of the dead port
    retired = check_retired_runs(port, sent);
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(port, i, value[i]);
    $display("port %0d: %0d frames sent to it, %0d retired, TX_PACKETS %0d TX_DISCARDS %0d STALL_EVENTS %0d",
             port, sent.size(), retired, value[CNT_TX_PACKETS], value[CNT_TX_DISCARDS], value[CNT_STALL_EVENTS]);
    if (retired < 2) tb_fail($sformatf("only %0d packets retired at the dead port", retired));
    whole = 0;
    foreach (env.monitors[port].log[i]) if (!env.monitors[port].log[i].error()) whole++;
    if (value[CNT_TX_DISCARDS] != retired || value[CNT_STALL_EVENTS] != 1 || value[CNT_TX_PACKETS] != whole)
      tb_fail($sformatf("port %0d counters do not match %0d retired packets and %0d whole frames seen",
                        port, retired, whole));
    apb_read(REG_ERR_LOG0, first);
    if (first[31:16] != {1'b1, 3'b000, 4'(ERR_STALL), 2'b00, 6'(port)}
        && first[31:16] != {1'b1, 3'b000, 4'(ERR_EGRESS_DROP), 2'b00, 6'(port)})
      tb_fail($sformatf("ERR_LOG0 %08h, expected a stall or drop report from node %0d", first, port));
    if (first[27:24] == ERR_STALL && first[15:4] != {8'(held_src), 4'(held_cls)})
      tb_fail($sformatf("ERR_LOG0 %08h does not name source %0d class %0d", first, held_src, held_cls));
  endtask
