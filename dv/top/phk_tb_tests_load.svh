  // offered load per port

  // A source gains its load in flits every cycle and presents a frame once it has gained the
  // frame's length, so frames queue at the driver while the port holds TREADY low.
  bit load_on[MAX_NODES];
  real load_rate[MAX_NODES];
  real load_credit[MAX_NODES];
  int unsigned load_min_flits[MAX_NODES];
  int unsigned load_max_flits[MAX_NODES];
  int load_dest[MAX_NODES];
  int load_cls[MAX_NODES];
  int unsigned load_other_cls[MAX_NODES];
  int unsigned load_other_pct[MAX_NODES];
  int unsigned load_next_flits[MAX_NODES];
  phk_tb_frame load_made[MAX_NODES][$];

  // Uniform destinations when dest is negative and a uniform class when cls is. Class
  // load_other_cls replaces cls in load_other_pct percent of the frames.
  function automatic void load_setup(int unsigned port, real rate, int unsigned min_flits, int unsigned max_flits,
                                     int dest, int cls);
    load_rate[port] = rate;
    load_credit[port] = 0.0;
    load_min_flits[port] = min_flits;
    load_max_flits[port] = max_flits;
    load_dest[port] = dest;
    load_cls[port] = cls;
    load_other_cls[port] = 0;
    load_other_pct[port] = 0;
    load_next_flits[port] = $urandom_range(max_flits, min_flits);
    load_made[port].delete();
    load_on[port] = 1;
  endfunction

  function automatic void load_stop_all();
    foreach (load_on[p]) load_on[p] = 0;
  endfunction

  always @(posedge clk) begin
    phk_tb_frame frame;
    int unsigned dest;
    int unsigned cls;
    if (env != null && !env.in_reset) begin
      for (int p = 0; p < NODES; p++) begin
        if (!load_on[p]) continue;
        load_credit[p] += load_rate[p];
        while (load_credit[p] >= real'(load_next_flits[p]) && env.drivers[p].pending.size() < 2) begin
          dest = load_dest[p] >= 0 ? load_dest[p] : $urandom_range(NODES - 1);
          cls = load_cls[p] >= 0 ? load_cls[p] : $urandom_range(NUM_CLASSES - 1);
          if ($urandom_range(99) < load_other_pct[p]) cls = load_other_cls[p];
          frame = env.generators[p].make_directed(p, dest, cls, load_next_flits[p], $urandom_range(KEEP_W, 1));
          env.send(frame);
          load_made[p].push_back(frame);
          load_credit[p] -= real'(load_next_flits[p]);
          load_next_flits[p] = $urandom_range(load_max_flits[p], load_min_flits[p]);
        end
      end
    end
  end
