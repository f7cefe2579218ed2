class phk_tb_scoreboard;
  phk_tb_model model;
  int unsigned nodes;

  // expected frames per flow (source, destination, class), oldest first
  phk_tb_frame flows[MAX_NODES * MAX_NODES * NUM_CLASSES][$];
  phk_tb_frame unbounded[$];
  phk_tb_frame watched[$];

  // packets in the fabric, those past the top age level and the watched ones in the zero band
  phk_tb_frame live[$];
  phk_tb_frame topped[$];
  phk_tb_frame zero_band[$];
  longint next_age_event;

  // destinations whose sinks drain, and those whose frames are all free
  bit draining[MAX_NODES];
  bit free_dest[MAX_NODES];

  // results
  longint frames_in;
  longint frames_dropped_ingress;
  longint frames_delivered;
  longint frames_error_delivered;
  longint frames_free_lost;
  longint good_delivered;
  longint good_flits_delivered;
  longint latency_sum;
  longint latency_max;
  phk_tb_frame last_delivered;

  // closing-beat rule, armed by the dead sink test
  int dead_port;
  bit dead_held_last;
  bit dead_rule_armed;
  bit dead_rule_seen;

  // ports whose error-marked frames are all ended by a closing beat
  bit closing_ports[MAX_NODES];
  longint closing_beats;

  // frames matched by an error-marked delivery
  phk_tb_frame marked[$];

  // frames of a flow fenced at their destination, which retires them, and frames whose
  // delivery is free, both named before they are accepted
  phk_tb_frame retire_only[$];
  phk_tb_frame free_early[$];

  // cycle from which a destination drains again after a planned stop
  longint resume_at[MAX_NODES];

  // Flows reset without the fence, whose delivery is free in every way from the reset on.
  // Their frames keep a bound, which limits how long their source may hold TREADY low.
  bit free_flow[int unsigned];
  longint free_flow_delivered;
  longint free_flow_unmatched;

  // Largest fair-share window in epochs since reset, 0 while the rule is off. A lower WINDOW
  // written later does not shorten the leads already stamped, so the largest one is kept.
  localparam logic [31:0] FAIR_RESET_VALUE = 32'h0020_0028;
  localparam longint ZERO_WAIT_BASE = 63472;
  longint fair_window;

  // margin of the delivered packets against their bounds
  longint bound_checked;
  longint bound_longest;
  real bound_worst;
  phk_tb_frame bound_worst_frame;

  function new(phk_tb_model model);
    this.model = model;
    nodes = model.nodes;
    dead_port = -1;
    foreach (draining[n]) begin
      draining[n] = 1;
      free_dest[n] = 0;
      closing_ports[n] = 0;
    end
    flush();
  endfunction

  function void flush();
    foreach (flows[k]) flows[k].delete();
    unbounded.delete();
    watched.delete();
    live.delete();
    topped.delete();
    zero_band.delete();
    next_age_event = 0;
    frames_in = 0;
    frames_dropped_ingress = 0;
    frames_delivered = 0;
    frames_error_delivered = 0;
    frames_free_lost = 0;
    good_delivered = 0;
    good_flits_delivered = 0;
    latency_sum = 0;
    latency_max = 0;
    last_delivered = null;
    dead_rule_armed = 0;
    closing_beats = 0;
    marked.delete();
    retire_only.delete();
    free_early.delete();
    foreach (resume_at[n]) resume_at[n] = 0;
    free_flow.delete();
    free_flow_delivered = 0;
    free_flow_unmatched = 0;
    bound_checked = 0;
    bound_longest = 0;
    bound_worst = 0.0;
    bound_worst_frame = null;
    fair_window = 0;
    set_fair(FAIR_RESET_VALUE);
  endfunction

  // FAIR as written over APB
  function void set_fair(logic [31:0] value);
    longint window;
    window = (value[22:16] > 64) ? 64 : longint'(value[22:16]);
    if (value[11:0] == 0) window = 0;
    if (window > fair_window) fair_window = window;
  endfunction

  // conditions 1 and 3 of the progress bound
  function longint window_cycles();
    return model.age_window() + 16 * fair_window;
  endfunction

  // a lead only delays the wrap, so condition 3 keeps the figure of a packet without one
  function longint zero_wait();
    return ZERO_WAIT_BASE;
  endfunction

  function int unsigned key(int unsigned src, int unsigned dest, int unsigned cls);
    return (src * MAX_NODES + dest) * NUM_CLASSES + cls;
  endfunction

  function void expect_frame(phk_tb_frame frame, longint now);
    bit bound_only;
    frames_in++;
    model.classify(frame);
    if (frame.outcome == OUTCOME_DROP) begin
      frames_dropped_ingress++;
      frame.resolved = 1;
      return;
    end
    if (free_dest[frame.dest]) model.release_frame(frame);
    foreach (retire_only[r]) if (retire_only[r] == frame) model.release_frame(frame);
    foreach (free_early[r]) if (free_early[r] == frame) model.release_frame(frame);
    bound_only = free_flow.exists(key(frame.src, frame.dest, frame.cls));
    if (bound_only) model.release_frame(frame);
    frame.stalls_before = model.stall_events;
    frame.held_before = model.ready_low[frame.src];
    if (now - frame.t_present >= model.top_age) topped.push_back(frame);
    for_later(frame);
    if (frame.outcome == OUTCOME_GOOD || bound_only) count_ahead(frame, now);
    model.outstanding_flits[frame.dest] += frame.flits;
    model.admitted_flits[frame.dest] += frame.flits;
    flows[key(frame.src, frame.dest, frame.cls)].push_back(frame);
    live.push_back(frame);
    if (frame.t_present + model.top_age < next_age_event) next_age_event = frame.t_present + model.top_age;
  endfunction

  function bit listed_in(const ref phk_tb_frame list[$], input phk_tb_frame frame);
    foreach (list[i]) if (list[i] == frame) return 1;
    return 0;
  endfunction

  // presented within the age window of the watched packet
  function bit in_window(phk_tb_frame watched_frame, phk_tb_frame other);
    return other.t_present < watched_frame.t_present + window_cycles();
  endfunction

  function void add_ahead(phk_tb_frame frame, longint flits);
    longint previous;
    previous = model.progress_bound(frame, frame.ahead);
    frame.ahead += flits;
    frame.deadline += model.progress_bound(frame, frame.ahead) - previous;
  endfunction

  // Packets ahead of a newly accepted one, among those in the fabric. The flits resolved
  // before it was accepted are kept in admitted_before for the zero band.
  function void count_ahead(phk_tb_frame frame, longint now);
    longint start;
    frame.admitted_before = model.admitted_flits[frame.dest] - model.outstanding_flits[frame.dest];
    frame.ahead = 0;
    if (now - frame.t_present >= zero_wait()) begin
      frame.ahead = model.outstanding_flits[frame.dest];
      zero_band.push_back(frame);
    end else begin
      foreach (live[i])
        if (!live[i].resolved && live[i].dest == frame.dest && (in_window(frame, live[i]) || listed_in(topped, live[i])))
          frame.ahead += live[i].flits;
    end
    start = frame.t_first_in > resume_at[frame.dest] ? frame.t_first_in : resume_at[frame.dest];
    frame.deadline = start + model.progress_bound(frame, frame.ahead);
    watched.push_back(frame);
    if (frame.t_present + zero_wait() < next_age_event) next_age_event = frame.t_present + zero_wait();
  endfunction

  // a newly accepted packet is ahead of the watched ones it can outrank
  function void for_later(phk_tb_frame frame);
    bit top;
    top = listed_in(topped, frame);
    foreach (watched[i]) begin
      phk_tb_frame earlier = watched[i];
      if (earlier.resolved || earlier.dest != frame.dest) continue;
      if (top || in_window(earlier, frame) || listed_in(zero_band, earlier)) add_ahead(earlier, frame.flits);
    end
  endfunction

  // A packet that reaches the top age level is ahead of every watched packet in the fabric
  // with it. A watched packet that reaches the zero band has every packet to its port ahead of
  // it that was not resolved when it was accepted.
  function void update_ages(longint now);
    longint next;
    if (now < next_age_event) return;
    next = now + model.top_age;
    foreach (live[i]) begin
      phk_tb_frame frame = live[i];
      if (frame.resolved || listed_in(topped, frame)) continue;
      if (now - frame.t_present < model.top_age) begin
        if (frame.t_present + model.top_age < next) next = frame.t_present + model.top_age;
        continue;
      end
      topped.push_back(frame);
      foreach (watched[j]) begin
        phk_tb_frame other = watched[j];
        if (other.resolved || other == frame || other.dest != frame.dest) continue;
        if (!in_window(other, frame) && !listed_in(zero_band, other)) add_ahead(other, frame.flits);
      end
    end
    foreach (watched[i]) begin
      phk_tb_frame frame = watched[i];
      if (frame.resolved || listed_in(zero_band, frame)) continue;
      if (now - frame.t_present < zero_wait()) begin
        if (frame.t_present + zero_wait() < next) next = frame.t_present + zero_wait();
        continue;
      end
      zero_band.push_back(frame);
      add_ahead(frame, model.admitted_flits[frame.dest] - frame.admitted_before - frame.flits - frame.ahead);
    end
    next_age_event = next;
  endfunction

  // age events are taken at the start of every edge, ahead of the transfers
  function void settle_bounds(longint now);
    update_ages(now);
  endfunction

  // The bound assumes the sink drained all along, so after a planned stop it restarts at the
  // resume cycle, with everything outstanding or still to arrive in an age window counted ahead.
  function void resume(int unsigned dest, longint now);
    longint ahead;
    longint deadline;
    resume_at[dest] = now;
    ahead = model.outstanding_flits[dest] + longint'(nodes) * (window_cycles() + MAX_FLITS);
    foreach (watched[i]) begin
      if (watched[i].dest != dest || watched[i].resolved) continue;
      deadline = now + model.progress_bound(watched[i], ahead);
      if (deadline > watched[i].deadline) watched[i].deadline = deadline;
    end
    draining[dest] = 1;
  endfunction

  // every frame of the flow, sent or still to come, becomes free
  function void free_flow_start(int unsigned src, int unsigned dest, int unsigned cls);
    free_flow[key(src, dest, cls)] = 1;
    foreach (flows[key(src, dest, cls)][i]) model.release_frame(flows[key(src, dest, cls)][i]);
  endfunction

  // a delivery of a free flow may be any of its frames, or one seen before
  function void observe_free(phk_tb_observed seen, int unsigned flow);
    string reason;
    foreach (flows[flow][i]) begin
      reason = seen.error() ? error_mismatch(flows[flow][i], seen) : mismatch(flows[flow][i], seen);
      if (reason != "") continue;
      resolve(flows[flow][i], 1);
      flows[flow][i].t_first_out = seen.t_first;
      flows[flow].delete(i);
      frames_delivered++;
      free_flow_delivered++;
      return;
    end
    free_flow_unmatched++;
  endfunction

  function bit was_marked(phk_tb_frame frame);
    foreach (marked[i]) if (marked[i] == frame) return 1;
    return 0;
  endfunction

  function void resolve(phk_tb_frame frame, bit delivered);
    frame.resolved = 1;
    frame.delivered = delivered;
    model.outstanding_flits[frame.dest] -= frame.flits;
    if (!delivered) model.lost(frame);
  endfunction

  // every in-flight frame to this port becomes free
  function void release_port(int unsigned port);
    for (int unsigned src = 0; src < nodes; src++)
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++)
        foreach (flows[key(src, port, cls)][i]) model.release_frame(flows[key(src, port, cls)][i]);
  endfunction

  function string mismatch(phk_tb_frame frame, phk_tb_observed seen);
    int unsigned want;
    want = frame.flits;
    if (seen.error()) return "error flag set";
    if (frame.outcome == OUTCOME_ERROR_FREE) return "frame with a body error delivered without the error flag";
    if (seen.data.size() != want) return $sformatf("%0d beats instead of %0d", seen.data.size(), want);
    for (int unsigned b = 0; b < want; b++) begin
      if (seen.keep[b] !== frame.keep[b])
        return $sformatf("beat %0d TKEEP %08h instead of %08h", b, seen.keep[b], frame.keep[b]);
      for (int unsigned i = 0; i < KEEP_W; i++)
        if (frame.keep[b][i] && seen.data[b][8*i+:8] !== frame.data[b][8*i+:8])
          return $sformatf("beat %0d byte %0d is %02h instead of %02h", b, i, seen.data[b][8*i+:8],
                           frame.data[b][8*i+:8]);
    end
    return "";
  endfunction

  // an error-marked frame keeps its flow place and at most its declared beats
  function string error_mismatch(phk_tb_frame frame, phk_tb_observed seen);
    if (frame.outcome == OUTCOME_GOOD) return "error flag set on a good frame";
    if (seen.data.size() > frame.flits)
      return $sformatf("error frame of %0d beats exceeds the declared %0d", seen.data.size(), frame.flits);
    return "";
  endfunction

  function void observe(phk_tb_observed seen, longint now);
    int unsigned src;
    int unsigned cls;
    int unsigned flow;
    string reason;
    phk_tb_frame frame;

    src = seen.src();
    cls = seen.cls();
    if (src >= nodes || cls >= NUM_CLASSES)
      tb_fail($sformatf("port %0d delivered a frame with source %0d class %0d", seen.port, src, cls));
    flow = key(src, seen.port, cls);
    model.seen(seen);
    check_closing(seen);
    if (free_flow.exists(flow)) begin
      observe_free(seen, flow);
      return;
    end

    for (int i = 0; i < flows[flow].size(); i++) begin
      frame = flows[flow][i];
      reason = seen.error() ? error_mismatch(frame, seen) : mismatch(frame, seen);
      if (reason == "") begin
        foreach (retire_only[r])
          if (retire_only[r] == frame)
            tb_fail($sformatf("port %0d delivered %s, whose flow is fenced there", seen.port, frame.describe()));
        for (int j = 0; j < i; j++) begin
          frames_free_lost++;
          resolve(flows[flow][j], 0);
        end
        for (int j = 0; j <= i; j++) void'(flows[flow].pop_front());
        resolve(frame, 1);
        frame.t_first_out = seen.t_first;
        check_delivery(frame, now);
        frames_delivered++;
        if (seen.error()) begin
          frames_error_delivered++;
          marked.push_back(frame);
        end
        if (frame.outcome == OUTCOME_GOOD) begin
          good_delivered++;
          good_flits_delivered += frame.flits;
          latency_sum += seen.t_first - frame.t_first_in;
          if (seen.t_first - frame.t_first_in > latency_max)
            latency_max = seen.t_first - frame.t_first_in;
        end
        last_delivered = frame;
        return;
      end
      if (frame.outcome == OUTCOME_GOOD)
        tb_fail($sformatf("port %0d: %s expected next in its flow, delivered frame (%0d beats, error %0d, first word %08h) differs: %s",
                          seen.port, frame.describe(), seen.data.size(), seen.error(),
                          seen.data[0][31:0], reason));
    end
    tb_fail($sformatf("port %0d delivered a frame from source %0d class %0d (%0d beats, error %0d, first word %08h) that was not sent",
                      seen.port, src, cls, seen.data.size(), seen.error(), seen.data[0][31:0]));
  endfunction

  // a beat held past the stall limit ends with a closing beat unless it was the last one
  function void check_closing(phk_tb_observed seen);
    int unsigned count;
    count = seen.data.size();
    if (closing_ports[seen.port] && seen.error()) begin
      if (seen.keep[count-1] != '0 || seen.data[count-1] != '0)
        tb_fail($sformatf("error-marked frame from %0d at port %0d ends without a closing beat (TKEEP %08h)",
                          seen.src(), seen.port, seen.keep[count-1]));
      closing_beats++;
    end
    if (!dead_rule_armed || seen.port != dead_port) return;
    dead_rule_armed = 0;
    dead_rule_seen = 1;
    if (dead_held_last) begin
      if (seen.error()) tb_fail("a held beat with TLAST was followed by an error-marked end");
      return;
    end
    if (count < 2 || seen.keep[count-1] != '0 || seen.data[count-1] != '0 || !seen.error())
      tb_fail($sformatf("frame held at port %0d did not end with a closing beat (TKEEP %08h, error %0d)",
                        dead_port, seen.keep[count-1], seen.error()));
  endfunction

  // The wait at admission is taken as every cycle since the first beat in which the source port
  // held TREADY low, which covers the wait of the packet's own head and of heads ahead of it at
  // its port.
  function longint bound_limit(phk_tb_frame frame);
    return frame.deadline + (model.stall_events - frame.stalls_before) * model.stall_limit
         + (model.ready_low[frame.src] - frame.held_before);
  endfunction

  // A packet delivered between two watchdog scans is checked here, or one late by less than
  // the scan interval would pass.
  function void check_delivery(phk_tb_frame frame, longint now);
    longint limit;
    real share;
    if (frame.outcome != OUTCOME_GOOD || !draining[frame.dest]) return;
    limit = bound_limit(frame);
    if (now > limit)
      tb_fail($sformatf("%s delivered at cycle %0d, after its bound of %0d cycles from cycle %0d (%0d flits ahead)",
                        frame.describe(), now, limit - frame.t_first_in, frame.t_first_in, frame.ahead));
    bound_checked++;
    if (now - frame.t_first_in > bound_longest) bound_longest = now - frame.t_first_in;
    share = real'(now - frame.t_first_in) / real'(limit - frame.t_first_in);
    if (share > bound_worst) begin
      bound_worst = share;
      bound_worst_frame = frame;
    end
  endfunction

  // progress of every packet whose destination drains
  function void check_progress(longint now);
    int unsigned kept;
    longint limit;
    kept = 0;
    foreach (watched[i]) begin
      phk_tb_frame frame = watched[i];
      if (frame.resolved) continue;
      if (frame.outcome != OUTCOME_GOOD) begin
        if (free_flow.exists(key(frame.src, frame.dest, frame.cls))) watched[kept++] = frame;
        continue;
      end
      limit = bound_limit(frame);
      if (draining[frame.dest] && now > limit)
        tb_fail($sformatf("%s not delivered within its bound of %0d cycles from cycle %0d (%0d flits ahead)",
                          frame.describe(), limit - frame.t_first_in, frame.t_first_in, frame.ahead));
      watched[kept++] = frame;
    end
    while (watched.size() > kept) void'(watched.pop_back());
    prune(live);
    prune(topped);
    prune(zero_band);
  endfunction

  function void prune(ref phk_tb_frame list[$]);
    int unsigned kept;
    kept = 0;
    foreach (list[i]) if (!list[i].resolved) list[kept++] = list[i];
    while (list.size() > kept) void'(list.pop_back());
  endfunction

  function int unsigned pending_good();
    int unsigned total;
    total = 0;
    foreach (unbounded[i]) if (!unbounded[i].resolved && unbounded[i].outcome == OUTCOME_GOOD) total++;
    foreach (watched[i]) if (!watched[i].resolved && watched[i].outcome == OUTCOME_GOOD) total++;
    return total;
  endfunction

  // after the drain, free frames still listed were dropped
  function void final_check();
    foreach (flows[k]) begin
      foreach (flows[k][i]) begin
        if (flows[k][i].outcome == OUTCOME_GOOD)
          tb_fail($sformatf("%s was never delivered", flows[k][i].describe()));
        frames_free_lost++;
        resolve(flows[k][i], 0);
      end
      flows[k].delete();
    end
  endfunction
endclass
