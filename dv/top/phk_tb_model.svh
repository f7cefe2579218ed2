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

  function new(int unsigned mesh_x, int unsigned mesh_y);
    this.mesh_x = mesh_x;
    this.mesh_y = mesh_y;
    nodes = mesh_x * mesh_y;
    drain_interval = 1;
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

  // ingress decision on the first beat: the lowest failing kind is reported
  function void classify(phk_tb_frame frame);
    bit failing[NUM_ERR_KINDS];
    foreach (failing[k]) failing[k] = 0;
    failing[ERR_DEST_RANGE] = frame.tuser.dest >= nodes;
    failing[ERR_DEST_DISABLED] = frame.tuser.dest < nodes && !port_enable[frame.tuser.dest];
    failing[ERR_CLASS_RANGE] = frame.tuser.cls >= NUM_CLASSES;
    failing[ERR_LEN_RANGE] = frame.length == 0 || frame.length > MAX_FRAME_BYTES;
    if (frame.body_fault() && frame.fault != FAULT_GAP && frame.bad_beat == 0)
      failing[body_kind(frame.fault)] = 1;
    failing[ERR_PORT_DISABLED] = !port_enable[frame.src];

    frame.hops = 0;
    frame.outcome = OUTCOME_GOOD;
    if (frame.body_fault()) frame.outcome = OUTCOME_ERROR_FREE;
    for (int k = 0; k < NUM_ERR_KINDS; k++) begin
      if (failing[k]) begin
        frame.outcome = OUTCOME_DROP;
        frame.drop_kind = err_kind_e'(k);
        break;
      end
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
        kind(frame.drop_kind, 1);
      end
      OUTCOME_GOOD: begin
        good_packets_in[frame.src]++;
        good_flits_in[frame.src] += frame.flits;
      end
      default: begin
        body_faults[frame.src]++;
        free_flits_in[frame.src] += frame.flits;
        free_packets_to[frame.dest]++;
        kind(body_kind(frame.fault), 1);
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

  function int unsigned class_factor_x3(int unsigned cls);
    int unsigned total;
    total = 0;
    foreach (weight[c]) total += weight[c];
    // a class of weight 0 is served only when no other class requests, so it has no bound
    if (weight[cls] == 0) return 32'hFFFF;
    if (cls == 0) return (3 * total + weight[0] - 1) / weight[0];
    return (3 * total * 256 + weight[cls] * (256 - c0_rate) - 1) / (weight[cls] * (256 - c0_rate));
  endfunction

  // progress bound of the specification, K rounded up in thirds
  function longint progress_bound(phk_tb_frame frame, longint ahead);
    longint work;
    work = longint'(frame.flits) + ahead + STORE_FLITS + 128 + MAX_FLITS * (frame.hops + 2);
    return 8 * frame.hops + 256 + c0_burst
         + (class_factor_x3(frame.cls) * drain_interval * work + 2) / 3;
  endfunction
endclass
