class phk_tb_axis_monitor;
  int unsigned port;
  phk_tb_observed current;

  // previous edge, for the hold checks
  bit stalled;
  logic [DATA_W-1:0] held_data;
  logic [KEEP_W-1:0] held_keep;
  bit held_last;
  m_tuser_t held_user;

  // statistics
  longint beats;
  longint frames;
  longint flits_from[MAX_NODES];
  longint last_activity;
  longint first_beat;

  // finished frames in arrival order, kept only when a test asks for them
  bit keep_log;
  phk_tb_observed log[$];

  function new(int unsigned port);
    this.port = port;
    clear();
    beats = 0;
    frames = 0;
    first_beat = -1;
    keep_log = 0;
    foreach (flits_from[s]) flits_from[s] = 0;
  endfunction

  function void clear();
    current = null;
    stalled = 0;
  endfunction

  // a finished frame is returned on its TLAST beat
  function phk_tb_observed sample(longint now, bit tvalid, bit tready, logic [DATA_W-1:0] tdata,
                                  logic [KEEP_W-1:0] tkeep, bit tlast, m_tuser_t tuser);
    phk_tb_observed done;
    done = null;

    if (stalled) begin
      if (!tvalid)
        tb_fail($sformatf("port %0d dropped TVALID before its beat was taken", port));
      if (tdata != held_data || tkeep != held_keep || tlast != held_last || tuser != held_user)
        tb_fail($sformatf("port %0d changed a held beat", port));
    end
    stalled = tvalid && !tready;
    held_data = tdata;
    held_keep = tkeep;
    held_last = tlast;
    held_user = tuser;

    if (tvalid && (tuser.cls >= NUM_CLASSES || tuser.src >= MAX_NODES || (tuser.error && !tlast)))
      tb_fail($sformatf("port %0d presented TUSER %03h on a beat with TLAST %0d", port, tuser, tlast));

    if (tvalid && tready) begin
      beats++;
      last_activity = now;
      if (first_beat < 0) first_beat = now;
      if (current == null) begin
        current = new();
        current.port = port;
        current.tuser_first = tuser;
        current.t_first = now;
      end else if (tuser.src != current.tuser_first.src || tuser.cls != current.tuser_first.cls) begin
        tb_fail($sformatf("port %0d changed TUSER source or class inside a frame", port));
      end
      current.data.push_back(tdata);
      current.keep.push_back(tkeep);
      if (tuser.src < MAX_NODES) flits_from[tuser.src]++;
      if (tlast) begin
        current.tuser_last = tuser;
        current.t_last = now;
        done = current;
        current = null;
        frames++;
        if (keep_log) log.push_back(done);
      end
    end
    return done;
  endfunction
endclass
