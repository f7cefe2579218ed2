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

  // sticky error kinds that must and may be seen
  bit kind_must[NUM_ERR_KINDS];
  bit kind_may[NUM_ERR_KINDS];

  // progress bound state
  int unsigned drain_interval;
  longint outstanding_flits[MAX_NODES];
  longint admitted_flits[MAX_NODES];
  longint stall_events;
  longint top_age;
  longint zero_age;

  function new(int unsigned mesh_x, int unsigned mesh_y);
    this.mesh_x = mesh_x;
    this.mesh_y = mesh_y;
    nodes = mesh_x * mesh_y;
    drain_interval = 1;
    // Cycles after the first beat was presented at which a level can first read 2047 or the
    // zero band. Both are taken one cycle early, so epoch rounding cannot put them late.
    top_age = 16 * 2046;
    zero_age = 65008;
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
    poisoned.delete();
    foreach (fenced[f]) fenced[f] = 0;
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

  // Ingress decision on the first beat. Every failing check reports its kind, and the lowest
  // decides the drop. A short beat with TKEEP not all ones is also a TKEEP hole.
  function void classify(phk_tb_frame frame);
    bit failing[NUM_ERR_KINDS];
    bit short_hole;
    foreach (failing[k]) failing[k] = 0;
    short_hole = frame.fault == FAULT_SHORT && frame.keep[frame.bad_beat] != '1;
    failing[ERR_DEST_RANGE] = frame.tuser.dest >= nodes;
    failing[ERR_DEST_DISABLED] = frame.tuser.dest < nodes && !port_enable[frame.tuser.dest];
    failing[ERR_CLASS_RANGE] = frame.tuser.cls >= NUM_CLASSES;
    failing[ERR_LEN_RANGE] = frame.length == 0 || frame.length > MAX_FRAME_BYTES;
    if (frame.body_fault() && frame.fault != FAULT_GAP && frame.bad_beat == 0 &&
        !failing[ERR_LEN_RANGE]) begin
      failing[body_kind(frame.fault)] = 1;
      if (short_hole) failing[ERR_KEEP_HOLE] = 1;
    end
    failing[ERR_PORT_DISABLED] = !port_enable[frame.src];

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
