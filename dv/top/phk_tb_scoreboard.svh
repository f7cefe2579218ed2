class phk_tb_scoreboard;
  phk_tb_model model;
  int unsigned nodes;

  // expected frames per flow (source, destination, class), oldest first
  phk_tb_frame flows[MAX_NODES * MAX_NODES * NUM_CLASSES][$];
  phk_tb_frame unbounded[$];
  phk_tb_frame watched[$];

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
  endfunction

  function int unsigned key(int unsigned src, int unsigned dest, int unsigned cls);
    return (src * MAX_NODES + dest) * NUM_CLASSES + cls;
  endfunction

  function void expect_frame(phk_tb_frame frame, longint now);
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
    frame.ahead = model.outstanding_flits[frame.dest];
    frame.admitted_before = model.admitted_flits[frame.dest];
    frame.stalls_before = model.stall_events;
    model.outstanding_flits[frame.dest] += frame.flits;
    model.admitted_flits[frame.dest] += frame.flits;
    flows[key(frame.src, frame.dest, frame.cls)].push_back(frame);
    if (frame.outcome == OUTCOME_GOOD) unbounded.push_back(frame);
  endfunction

  // the bound counts packets to the same port accepted up to an age window later
  function void settle_bounds(longint now);
    phk_tb_frame frame;
    longint start;
    while (unbounded.size() != 0 && unbounded[0].t_first_in + model.age_window() <= now) begin
      frame = unbounded.pop_front();
      frame.ahead += model.admitted_flits[frame.dest] - frame.admitted_before - frame.flits;
      start = frame.t_first_in > resume_at[frame.dest] ? frame.t_first_in : resume_at[frame.dest];
      frame.deadline = start + model.progress_bound(frame, frame.ahead);
      watched.push_back(frame);
    end
  endfunction

  // The bound assumes the sink drained all along, so after a planned stop it restarts at the
  // resume cycle, with everything outstanding or still to arrive in an age window counted ahead.
  function void resume(int unsigned dest, longint now);
    longint ahead;
    longint deadline;
    resume_at[dest] = now;
    ahead = model.outstanding_flits[dest] + longint'(nodes) * (model.age_window() + MAX_FLITS);
    foreach (watched[i]) begin
      if (watched[i].dest != dest || watched[i].resolved) continue;
      deadline = now + model.progress_bound(watched[i], ahead);
      if (deadline > watched[i].deadline) watched[i].deadline = deadline;
    end
    draining[dest] = 1;
  endfunction

  function bit was_marked(phk_tb_frame frame);
    foreach (marked[i]) if (marked[i] == frame) return 1;
    return 0;
  endfunction

  function void resolve(phk_tb_frame frame, bit delivered);
    frame.resolved = 1;
    frame.delivered = delivered;
    model.outstanding_flits[frame.dest] -= frame.flits;
    if (!delivered) model.lost_to[frame.dest]++;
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

  // progress of every packet whose destination drains
  function void check_progress(longint now);
    int unsigned kept;
    longint limit;
    kept = 0;
    foreach (watched[i]) begin
      phk_tb_frame frame = watched[i];
      if (frame.resolved || frame.outcome != OUTCOME_GOOD) continue;
      limit = frame.deadline + (model.stall_events - frame.stalls_before) * model.stall_limit;
      if (draining[frame.dest] && now > limit)
        tb_fail($sformatf("%s not delivered within its bound of %0d cycles from cycle %0d (%0d flits ahead)",
                          frame.describe(), limit - frame.t_first_in, frame.t_first_in, frame.ahead));
      watched[kept++] = frame;
    end
    while (watched.size() > kept) void'(watched.pop_back());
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
