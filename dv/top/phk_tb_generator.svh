class phk_tb_generator;
  int unsigned nodes;
  int unsigned next_id;

  // traffic profile
  int unsigned min_flits;
  int unsigned max_flits;
  int unsigned max_class;
  bit exclude_self;
  int hot_dest;
  int favour_dest;
  int unsigned favour_pct;
  int unsigned fault_permille;
  int unsigned long_pct;
  int unsigned long_flits;
  int fixed_class;
  bit full_beats;
  bit fast;
  int unsigned gap_pct;
  int unsigned max_gap;
  int unsigned gap_limit;
  bit allowed_dest[MAX_NODES];

  // length buckets, drawn by weight when short_weighted is set
  bit short_weighted;
  int unsigned bucket_max[$];
  int unsigned bucket_weight[$];

  fault_e fault_list[$];

  // frames made since the log was last cleared, when a test asks for them
  bit keep_made;
  phk_tb_frame made[$];

  function new(int unsigned nodes);
    this.nodes = nodes;
    next_id = 1;
    keep_made = 0;
    fault_list = '{FAULT_DEST_RANGE, FAULT_CLASS_RANGE, FAULT_LEN_ZERO, FAULT_LEN_OVER, FAULT_SHORT,
                   FAULT_LONG, FAULT_KEEP_HOLE, FAULT_KEEP_COUNT, FAULT_KEEP_SPLIT, FAULT_GAP};
    set_uniform();
  endfunction

  function void set_uniform();
    min_flits = 1;
    max_flits = MAX_FLITS;
    max_class = NUM_CLASSES - 1;
    exclude_self = 0;
    hot_dest = -1;
    favour_dest = -1;
    favour_pct = 0;
    fault_permille = 0;
    long_pct = 0;
    long_flits = MAX_FLITS;
    fixed_class = -1;
    full_beats = 0;
    fast = 0;
    short_weighted = 0;
    bucket_max = '{4, 32, 128, MAX_FLITS};
    bucket_weight = '{50, 25, 15, 10};
    gap_pct = 0;
    max_gap = 4;
    gap_limit = GAP_LIMIT_RESET;
    foreach (allowed_dest[d]) allowed_dest[d] = d < nodes;
  endfunction

  function phk_tb_frame make(int unsigned src, fault_e fault = FAULT_NONE);
    phk_tb_frame frame = new(nodes, src);
    int unsigned tries;

    frame.min_flits = min_flits;
    frame.max_flits = max_flits;
    frame.max_class = max_class;
    frame.exclude_self = exclude_self;
    frame.hot_dest = hot_dest;
    tries = 0;
    do begin
      if (fast) frame.pick_fast();
      else if (!frame.randomize()) tb_fail("frame header randomization failed");
      tries++;
    end while (!allowed_dest[frame.dest] && tries < 1000);
    if (!allowed_dest[frame.dest]) tb_fail("no allowed destination for the generator");
    if (favour_dest >= 0 && $urandom_range(99) < favour_pct) frame.dest = favour_dest;
    if (short_weighted) frame.flits = weighted_flits();
    if (long_pct > 0 && $urandom_range(99) < long_pct) frame.flits = long_flits;
    if (fixed_class >= 0) frame.cls = fixed_class;
    if (full_beats) frame.last_bytes = KEEP_W;

    if (fault == FAULT_NONE && fault_permille > 0 && $urandom_range(999) < fault_permille)
      fault = fault_list[$urandom_range(fault_list.size() - 1)];
    return finish(frame, fault);
  endfunction

  // bucket by weight, then uniform within the bucket, clipped to the profile
  function int unsigned weighted_flits();
    int unsigned total;
    int unsigned pick;
    int unsigned low;
    int unsigned flits;
    total = 0;
    foreach (bucket_weight[i]) total += bucket_weight[i];
    pick = $urandom_range(total - 1);
    low = 1;
    flits = min_flits;
    foreach (bucket_max[i]) begin
      if (pick < bucket_weight[i]) begin
        flits = $urandom_range(bucket_max[i], low);
        break;
      end
      pick -= bucket_weight[i];
      low = bucket_max[i] + 1;
    end
    if (flits < min_flits) flits = min_flits;
    if (flits > max_flits) flits = max_flits;
    return flits;
  endfunction

  function phk_tb_frame make_directed(int unsigned src, int unsigned dest, int unsigned cls,
                                      int unsigned flits, int unsigned last_bytes,
                                      fault_e fault = FAULT_NONE);
    phk_tb_frame frame = new(nodes, src);
    frame.dest = dest;
    frame.cls = cls;
    frame.flits = flits;
    frame.last_bytes = last_bytes;
    return finish(frame, fault);
  endfunction

  function phk_tb_frame finish(phk_tb_frame frame, fault_e fault);
    frame.id = next_id++;
    frame.fault = fault;
    frame.build(gap_limit, gap_pct, max_gap);
    if (keep_made) made.push_back(frame);
    return frame;
  endfunction
endclass
