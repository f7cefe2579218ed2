class phk_tb_model;
  int unsigned mesh_x;
  int unsigned mesh_y;
  int unsigned nodes;

  // configuration as last written over APB
  bit port_enable[MAX_NODES];
  bit xy_only;
  int unsigned stall_limit;
  int unsigned gap_limit;
  int unsigned c0_rate;
  int unsigned c0_burst;
  int unsigned weight[NUM_CLASSES];

  // tallies behind the counter checks
  longint frames_taken[MAX_NODES];
  longint drops_fixed[MAX_NODES];
  longint body_faults[MAX_NODES];
  longint good_packets_in[MAX_NODES];
  longint good_flits_in[MAX_NODES];
  longint free_flits_in[MAX_NODES];
  longint free_packets_to[MAX_NODES];
  longint seen_frames[MAX_NODES];
  longint seen_error_frames[MAX_NODES];
  longint seen_beats[MAX_NODES];
  longint lost_to[MAX_NODES];
  bit discard_seen;

  // injected ECC faults, per node where they must be counted
  longint ecc_single_at[MAX_NODES];
  longint ecc_double_at[MAX_NODES];
  longint hdr_repairs_at[MAX_NODES];
  phk_tb_frame poisoned[$];

  // Flows fenced at their source after a lost admission word. Their frames are dropped at
  // admission and still count in RX_PACKETS and RX_FLITS.
  bit fenced[MAX_NODES * MAX_NODES * NUM_CLASSES];
  longint fenced_drops[MAX_NODES];
  longint fenced_flits[MAX_NODES];

  // port enable writes under traffic, and the enables before them
  int unsigned config_delay;
  phk_tb_apb_request enable_write[MAX_NODES];
  bit enable_before[MAX_NODES];

  // frames that may have been dropped at the ingress or admitted, with the kinds that may
  // head the error log for them and the range of reports they make
  phk_tb_frame either[$];
  bit either_id[longint];
  logic [NUM_ERR_KINDS-1:0] first_kinds[longint];
  int unsigned reports_low[longint];
  int unsigned reports_high[longint];

  // frames not delivered, split by where they can have been lost
  bit egress_free[longint];
  longint lost_admitted_to[MAX_NODES];
  longint lost_egress_to[MAX_NODES];
  longint lost_either_from[MAX_NODES];
  longint lost_ingress_from[MAX_NODES];

  // sticky error kinds that must and may be seen
  bit kind_must[NUM_ERR_KINDS];
  bit kind_may[NUM_ERR_KINDS];

  // progress bound state
  int unsigned drain_interval;
  longint outstanding_flits[MAX_NODES];
  longint admitted_flits[MAX_NODES];
  longint stall_events;
  longint top_age;

  // Cycles out of reset in which the ingress of a port held TREADY low. A head that waits at
  // admission for space holds it low, so the count from the first beat of a packet on is an
  // upper bound of the wait A of its progress bound.
  longint ready_low[MAX_NODES];
  longint zero_age;

  function new(int unsigned mesh_x, int unsigned mesh_y);
    this.mesh_x = mesh_x;
    this.mesh_y = mesh_y;
    nodes = mesh_x * mesh_y;
    drain_interval = 1;
    config_delay = 8;
    // Cycles after the first beat was presented at which a level can first read 2047 or the
    // zero band. Both are taken one cycle early, so epoch rounding cannot put them late.
    top_age = 16 * 2046;
    zero_age = 63472;
    reset();
  endfunction

  function void reset();
    foreach (port_enable[n]) port_enable[n] = n < nodes;
    xy_only = 0;
    stall_limit = STALL_LIMIT_RESET;
    gap_limit = GAP_LIMIT_RESET;
    c0_rate = C0_RATE_RESET;
    c0_burst = C0_BURST_RESET;
    foreach (weight[c]) weight[c] = WEIGHT_RESET;
    clear_tallies();
    clear_kinds();
    foreach (outstanding_flits[n]) begin
      outstanding_flits[n] = 0;
      admitted_flits[n] = 0;
    end
    stall_events = 0;
    foreach (ready_low[n]) ready_low[n] = 0;
    poisoned.delete();
    foreach (fenced[f]) fenced[f] = 0;
    foreach (enable_write[n]) enable_write[n] = null;
    either.delete();
    either_id.delete();
    first_kinds.delete();
    reports_low.delete();
    reports_high.delete();
    egress_free.delete();
  endfunction

  // frame ids count per source
  function longint frame_key(phk_tb_frame frame);
    return (longint'(frame.src) << 32) | frame.id;
  endfunction

  function int unsigned flow_index(int unsigned src, int unsigned dest, int unsigned cls);
    return (src * MAX_NODES + dest) * NUM_CLASSES + cls;
  endfunction

  function void fence(int unsigned src, int unsigned dest, int unsigned cls, bit on);
    fenced[flow_index(src, dest, cls)] = on;
  endfunction

  function void clear_tallies();
    for (int n = 0; n < MAX_NODES; n++) begin
      frames_taken[n] = 0;
      drops_fixed[n] = 0;
      body_faults[n] = 0;
      good_packets_in[n] = 0;
      good_flits_in[n] = 0;
      free_flits_in[n] = 0;
      free_packets_to[n] = 0;
      seen_frames[n] = 0;
      seen_error_frames[n] = 0;
      seen_beats[n] = 0;
      lost_to[n] = 0;
      ecc_single_at[n] = 0;
      ecc_double_at[n] = 0;
      hdr_repairs_at[n] = 0;
      fenced_drops[n] = 0;
      fenced_flits[n] = 0;
      lost_admitted_to[n] = 0;
      lost_egress_to[n] = 0;
      lost_either_from[n] = 0;
      lost_ingress_from[n] = 0;
    end
    discard_seen = 0;
  endfunction

  function void clear_kinds();
    foreach (kind_must[k]) begin
      kind_must[k] = 0;
      kind_may[k] = 0;
    end
  endfunction

  // packets accepted up to this many cycles after P can outrank it, one epoch plus the hop
  // charge over the diameter
  function longint age_window();
    return 16 + 32 * longint'(mesh_x + mesh_y - 2);
  endfunction

  function int unsigned hops(int unsigned src, int unsigned dest);
    int dx;
    int dy;
    dx = int'(dest % mesh_x) - int'(src % mesh_x);
    dy = int'(dest / mesh_x) - int'(src / mesh_x);
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
  endfunction

  function void kind(err_kind_e kind, bit must);
    kind_may[kind] = 1;
    if (must) kind_must[kind] = 1;
  endfunction

  function err_kind_e body_kind(fault_e fault);
    case (fault)
      FAULT_SHORT: return ERR_SHORT_FRAME;
      FAULT_LONG: return ERR_LONG_FRAME;
      FAULT_GAP: return ERR_GAP;
      default: return ERR_KEEP_HOLE;
    endcase
  endfunction

  // Enable sampled at cycle t, 2 for either value. A started write is taken to end two cycles
  // after its setup, because register writes take no wait states.
  function int unsigned enable_seen(int unsigned port, longint t);
    phk_tb_apb_request request;
    longint write_end;
    request = enable_write[port];
    if (request == null) return port_enable[port];
    if (request.done) write_end = request.t_end;
    else if (request.t_start >= 0) write_end = request.t_start + 2;
    else return enable_before[port];
    if (t < write_end) return enable_before[port];
    if (t <= write_end + config_delay) return 2;
    return port_enable[port];
  endfunction

  // Head checks with the given enables, without counting. Every failing check reports its
  // kind, and the lowest decides the drop. A short beat with TKEEP not all ones is also a TKEEP
  // hole.
  function void decide(phk_tb_frame frame, bit src_on, bit dest_on);
    bit failing[NUM_ERR_KINDS];
    bit short_hole;
    foreach (failing[k]) failing[k] = 0;
    short_hole = frame.fault == FAULT_SHORT && frame.keep[frame.bad_beat] != '1;
    failing[ERR_DEST_RANGE] = frame.tuser.dest >= nodes;
    failing[ERR_DEST_DISABLED] = frame.tuser.dest < nodes && !dest_on;
    failing[ERR_CLASS_RANGE] = frame.tuser.cls >= NUM_CLASSES;
    failing[ERR_LEN_RANGE] = frame.length == 0 || frame.length > MAX_FRAME_BYTES;
    if (frame.body_fault() && frame.fault != FAULT_GAP && frame.bad_beat == 0 &&
        !failing[ERR_LEN_RANGE]) begin
      failing[body_kind(frame.fault)] = 1;
      if (short_hole) failing[ERR_KEEP_HOLE] = 1;
    end
    failing[ERR_PORT_DISABLED] = !src_on;

    frame.hops = 0;
    frame.outcome = OUTCOME_GOOD;
    frame.ingress_kinds = '0;
    if (frame.body_fault()) begin
      frame.outcome = OUTCOME_ERROR_FREE;
      frame.ingress_kinds[body_kind(frame.fault)] = 1'b1;
      if (short_hole) frame.ingress_kinds[ERR_KEEP_HOLE] = 1'b1;
    end
    for (int k = 0; k < NUM_ERR_KINDS; k++) begin
      if (failing[k] && frame.outcome != OUTCOME_DROP) begin
        frame.outcome = OUTCOME_DROP;
        frame.drop_kind = err_kind_e'(k);
        frame.ingress_kinds = '0;
      end
      if (failing[k]) frame.ingress_kinds[k] = 1'b1;
    end
  endfunction

  // ingress decision on the first beat
  function void classify(phk_tb_frame frame);
    int unsigned src_state;
    int unsigned dest_state;
    src_state = enable_seen(frame.src, frame.t_first_in);
    dest_state = frame.tuser.dest < nodes ? enable_seen(frame.tuser.dest, frame.t_first_in) : 1;
    if (src_state == 2 || dest_state == 2) begin
      classify_either(frame, src_state, dest_state);
      return;
    end
    decide(frame, src_state[0], dest_state[0]);

    if (frame.outcome == OUTCOME_GOOD && fenced[flow_index(frame.src, frame.dest, frame.cls)]) begin
      frame.outcome = OUTCOME_DROP;
      frames_taken[frame.src]++;
      drops_fixed[frame.src]++;
      fenced_drops[frame.src]++;
      fenced_flits[frame.src] += frame.flits;
      return;
    end
    if (frame.outcome != OUTCOME_DROP) frame.hops = hops(frame.src, frame.dest);
    if (frame.outcome == OUTCOME_GOOD && is_poisoned(frame)) begin
      frame.outcome = OUTCOME_ERROR_FREE;
      frames_taken[frame.src]++;
      free_flits_in[frame.src] += frame.flits;
      free_packets_to[frame.dest]++;
      return;
    end
    account(frame);
  endfunction

  // a frame that meets an enable write, tried with every pair of values it may see
  function void classify_either(phk_tb_frame frame, int unsigned src_state, int unsigned dest_state);
    logic [NUM_ERR_KINDS-1:0] kinds_all;
    logic [NUM_ERR_KINDS-1:0] kinds_any;
    logic [NUM_ERR_KINDS-1:0] heads;
    int unsigned low;
    int unsigned high;
    bit dropped;
    bit admitted;
    outcome_e admitted_as;

    kinds_all = '1;
    kinds_any = '0;
    heads = '0;
    low = NUM_ERR_KINDS;
    high = 0;
    dropped = 0;
    admitted = 0;
    admitted_as = OUTCOME_GOOD;
    for (int s = 0; s < 2; s++) begin
      for (int d = 0; d < 2; d++) begin
        if (src_state != 2 && s != int'(src_state)) continue;
        if (dest_state != 2 && d != int'(dest_state)) continue;
        if (frame.src == frame.tuser.dest && s != d) continue;
        decide(frame, s[0], d[0]);
        kinds_all &= frame.ingress_kinds;
        kinds_any |= frame.ingress_kinds;
        if ($countones(frame.ingress_kinds) < low) low = $countones(frame.ingress_kinds);
        if ($countones(frame.ingress_kinds) > high) high = $countones(frame.ingress_kinds);
        if (frame.outcome == OUTCOME_DROP) begin
          dropped = 1;
          heads[frame.drop_kind] = 1'b1;
        end else begin
          admitted = 1;
          admitted_as = frame.outcome;
          if (frame.body_fault()) heads[body_kind(frame.fault)] = 1'b1;
        end
      end
    end

    frames_taken[frame.src]++;
    for (int k = 0; k < NUM_ERR_KINDS; k++) if (kinds_any[k]) kind(err_kind_e'(k), kinds_all[k]);
    frame.ingress_kinds = kinds_any;
    first_kinds[frame_key(frame)] = heads;
    reports_low[frame_key(frame)] = low;
    reports_high[frame_key(frame)] = high;
    if (!admitted) begin
      frame.outcome = OUTCOME_DROP;
      drops_fixed[frame.src]++;
      return;
    end

    // dropped whole, or admitted and then free, since an admitted one can meet discard
    frame.hops = hops(frame.src, frame.dest);
    free_flits_in[frame.src] += frame.flits;
    free_packets_to[frame.dest]++;
    if (dest_state == 2) egress_free[frame_key(frame)] = 1;
    if (admitted_as == OUTCOME_ERROR_FREE) begin
      body_faults[frame.src]++;
      frame.outcome = OUTCOME_ERROR_FREE;
      kind(ERR_EGRESS_DROP, 0);
    end else begin
      frame.outcome = OUTCOME_ANY;
      either_id[frame_key(frame)] = 1;
    end
    either.push_back(frame);
  endfunction

  // frame not delivered, counted where it can have been lost
  function void lost(phk_tb_frame frame);
    lost_to[frame.dest]++;
    if (either_id.exists(frame_key(frame))) begin
      lost_either_from[frame.src]++;
      if (!egress_free.exists(frame_key(frame))) lost_ingress_from[frame.src]++;
      else lost_egress_to[frame.dest]++;
    end else if (frame.body_fault()) begin
      lost_egress_to[frame.dest]++;
    end else begin
      lost_admitted_to[frame.dest]++;
      lost_egress_to[frame.dest]++;
    end
  endfunction

  // a frame whose payload the bench corrupts beyond repair
  function void expect_poison(phk_tb_frame frame);
    poisoned.push_back(frame);
  endfunction

  function bit is_poisoned(phk_tb_frame frame);
    foreach (poisoned[i]) if (poisoned[i] == frame) return 1;
    return 0;
  endfunction

  function void account(phk_tb_frame frame);
    frames_taken[frame.src]++;
    case (frame.outcome)
      OUTCOME_DROP: begin
        drops_fixed[frame.src]++;
        for (int k = 0; k < NUM_ERR_KINDS; k++) if (frame.ingress_kinds[k]) kind(err_kind_e'(k), 1);
      end
      OUTCOME_GOOD: begin
        good_packets_in[frame.src]++;
        good_flits_in[frame.src] += frame.flits;
      end
      default: begin
        body_faults[frame.src]++;
        free_flits_in[frame.src] += frame.flits;
        free_packets_to[frame.dest]++;
        for (int k = 0; k < NUM_ERR_KINDS; k++) if (frame.ingress_kinds[k]) kind(err_kind_e'(k), 1);
        kind(ERR_EGRESS_DROP, 0);
      end
    endcase
  endfunction

  // an admitted frame whose delivery is no longer required
  function void release_frame(phk_tb_frame frame);
    egress_free[frame_key(frame)] = 1;
    if (frame.outcome == OUTCOME_GOOD) free_packets_to[frame.dest]++;
    frame.outcome = OUTCOME_ANY;
  endfunction

  function void seen(phk_tb_observed frame);
    seen_frames[frame.port]++;
    seen_beats[frame.port] += frame.data.size();
    if (frame.error()) begin
      seen_error_frames[frame.port]++;
      kind(ERR_ERROR_DELIVERY, !discard_seen);
    end
  endfunction

  // K of the progress bound as numerator over denominator
  function void class_factor(int unsigned cls, output longint numerator, output longint denominator);
    longint total;
    total = 0;
    foreach (weight[c]) total += weight[c];
    // A class of weight 0 is served only when no other class requests, so it has no bound. A
    // factor far above any other stands in for it, to keep the loss check.
    if (weight[cls] == 0) begin
      numerator = 32'hFFFF;
      denominator = 3;
    end else if (cls == 0) begin
      numerator = total;
      denominator = weight[0];
    end else begin
      numerator = total * 256;
      denominator = longint'(weight[cls]) * (256 - c0_rate);
    end
  endfunction

  function longint progress_bound(phk_tb_frame frame, longint ahead);
    longint work;
    longint numerator;
    longint denominator;
    class_factor(frame.cls, numerator, denominator);
    work = longint'(frame.flits) + ahead + STORE_FLITS + MAX_FLITS * (frame.hops + 2);
    return 8 * frame.hops + 256 + c0_burst
         + (numerator * drain_interval * work + denominator - 1) / denominator;
  endfunction
endclass
