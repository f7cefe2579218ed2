class phk_tb_frame;
  rand logic [TUSER_DEST_W-1:0] dest;
  rand logic [TUSER_CLASS_W-1:0] cls;
  rand int unsigned flits;
  rand int unsigned last_bytes;

  // generator knobs
  int unsigned nodes;
  int unsigned src;
  int unsigned min_flits;
  int unsigned max_flits;
  int unsigned max_class;
  bit exclude_self;
  int hot_dest;

  constraint c_dest {
    dest < nodes;
    exclude_self -> dest != src;
    hot_dest >= 0 -> dest == hot_dest;
  }
  constraint c_class {cls <= max_class;}
  constraint c_length {
    flits >= min_flits;
    flits <= max_flits;
    last_bytes >= 1;
    last_bytes <= KEEP_W;
  }

  // identity and stimulus
  int unsigned id;
  fault_e fault;
  int unsigned length;
  int unsigned beats;
  int unsigned bad_beat;
  s_tuser_t tuser;
  logic [DATA_W-1:0] data[$];
  logic [KEEP_W-1:0] keep[$];
  int unsigned gap_before[$];

  // model state
  outcome_e outcome;
  err_kind_e drop_kind;
  logic [NUM_ERR_KINDS-1:0] ingress_kinds;
  longint t_present;
  longint t_first_in;
  longint t_last_in;
  longint t_first_out;
  longint deadline;
  longint ahead;
  longint admitted_before;
  longint stalls_before;
  longint held_before;
  bit resolved;
  bit delivered;
  int unsigned hops;

  function new(int unsigned nodes = 16, int unsigned src = 0);
    this.nodes = nodes;
    this.src = src;
    min_flits = 1;
    max_flits = MAX_FLITS;
    max_class = NUM_CLASSES - 1;
    exclude_self = 0;
    hot_dest = -1;
    fault = FAULT_NONE;
    outcome = OUTCOME_GOOD;
    drop_kind = ERR_ECC_SINGLE;
    ingress_kinds = '0;
    t_present = -1;
    t_first_in = -1;
    t_last_in = -1;
    t_first_out = -1;
    deadline = 0;
    held_before = 0;
  endfunction

  // header chosen without the solver, for bulk traffic
  function void pick_fast();
    do dest = $urandom_range(nodes - 1); while (exclude_self && dest == src);
    if (hot_dest >= 0) dest = hot_dest;
    cls = $urandom_range(max_class);
    flits = $urandom_range(max_flits, min_flits);
    last_bytes = $urandom_range(KEEP_W, 1);
  endfunction

  static function logic [KEEP_W-1:0] keep_of(int unsigned bytes);
    if (bytes >= KEEP_W) return '1;
    return (KEEP_W'(1) << bytes) - 1;
  endfunction

  // beats, keeps, gaps and the fault itself
  function void build(int unsigned gap_limit, int unsigned gap_pct, int unsigned max_gap);
    logic [DATA_W-1:0] word;
    int unsigned shift;
    int unsigned count;

    if (fault == FAULT_SHORT || fault == FAULT_KEEP_HOLE || fault == FAULT_GAP)
      if (flits < 2) flits = 2 + $urandom_range(6);
    if (fault == FAULT_KEEP_SPLIT && last_bytes == KEEP_W) last_bytes = $urandom_range(KEEP_W - 1, 1);
    if (fault == FAULT_LEN_OVER || fault == FAULT_LEN_ZERO) flits = 1 + $urandom_range(7);
    length = (flits - 1) * KEEP_W + last_bytes;
    beats = flits;
    bad_beat = flits;

    if (fault == FAULT_DEST_RANGE) dest = nodes + $urandom_range(255 - nodes);
    if (fault == FAULT_CLASS_RANGE) cls = NUM_CLASSES + $urandom_range(7 - NUM_CLASSES);
    if (fault == FAULT_LEN_ZERO) length = 0;
    if (fault == FAULT_LEN_OVER) length = MAX_FRAME_BYTES + 1 + $urandom_range(16383 - MAX_FRAME_BYTES - 1);
    if (fault == FAULT_SHORT) begin
      beats = 1 + $urandom_range(flits - 2);
      bad_beat = beats - 1;
    end
    if (fault == FAULT_LONG) begin
      beats = flits + 1 + $urandom_range(2);
      bad_beat = flits - 1;
    end

    tuser.length = BYTE_LEN_W'(length);
    tuser.cls = cls;
    tuser.dest = dest;

    data.delete();
    keep.delete();
    gap_before.delete();
    for (int unsigned b = 0; b < beats; b++) begin
      for (int w = 0; w < DATA_W / 32; w++) word[32*w+:32] = $urandom;
      if (b == 0) word[31:0] = id;
      data.push_back(word);
      keep.push_back(b == flits - 1 ? keep_of(last_bytes) : '1);
      if (b > 0 && gap_pct > 0 && $urandom_range(99) < gap_pct)
        gap_before.push_back(1 + $urandom_range(max_gap - 1));
      else gap_before.push_back(0);
    end

    if (fault == FAULT_SHORT) keep[beats-1] = keep_of($urandom_range(KEEP_W, 1));
    if (fault == FAULT_KEEP_HOLE) begin
      bad_beat = $urandom_range(flits - 2);
      keep[bad_beat] = ~(KEEP_W'(1) << $urandom_range(KEEP_W - 1));
    end
    if (fault == FAULT_KEEP_COUNT) begin
      do count = $urandom_range(KEEP_W, 1); while (count == last_bytes);
      keep[flits-1] = keep_of(count);
      bad_beat = flits - 1;
    end
    if (fault == FAULT_KEEP_SPLIT) begin
      shift = 1 + $urandom_range(KEEP_W - last_bytes - 1);
      keep[flits-1] = keep_of(last_bytes) << shift;
      bad_beat = flits - 1;
    end
    if (fault == FAULT_GAP) begin
      bad_beat = 1 + $urandom_range(flits - 2);
      gap_before[bad_beat] = gap_limit + 1 + $urandom_range(8);
    end
  endfunction

  function bit body_fault();
    return fault inside {FAULT_SHORT, FAULT_LONG, FAULT_KEEP_HOLE, FAULT_KEEP_COUNT,
                         FAULT_KEEP_SPLIT, FAULT_GAP};
  endfunction

  function string describe();
    return $sformatf("frame %0d (src %0d dest %0d class %0d, %0d bytes, %0d beats, %s, %s)", id, src,
                     dest, cls, length, beats, fault.name(), outcome.name());
  endfunction
endclass

class phk_tb_observed;
  int unsigned port;
  logic [DATA_W-1:0] data[$];
  logic [KEEP_W-1:0] keep[$];
  m_tuser_t tuser_first;
  m_tuser_t tuser_last;
  longint t_first;
  longint t_last;

  function int unsigned src();
    return tuser_first.src;
  endfunction

  function int unsigned cls();
    return tuser_first.cls;
  endfunction

  function bit error();
    return tuser_last.error;
  endfunction
endclass
