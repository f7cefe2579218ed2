class phk_tb_axis_driver;
  int unsigned port;

  // pin values for the next cycle
  bit tvalid;
  logic [DATA_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  bit tlast;
  s_tuser_t tuser;

  phk_tb_frame pending[$];
  phk_tb_frame current;
  int unsigned beat;
  int unsigned gap_left;
  int unsigned idle_left;
  int unsigned idle_pct;
  int unsigned max_idle;
  bit hold;
  bit junk_user;

  // statistics
  longint beats_accepted;
  longint frames_done;

  function new(int unsigned port);
    this.port = port;
    tvalid = 0;
    tdata = '0;
    tkeep = '0;
    tlast = 0;
    tuser = '0;
    idle_pct = 0;
    max_idle = 4;
    hold = 0;
    junk_user = 1;
    clear();
  endfunction

  function void clear();
    current = null;
    beat = 0;
    gap_left = 0;
    idle_left = 0;
    tvalid = 0;
  endfunction

  function bit busy();
    return current != null || pending.size() != 0;
  endfunction

  // returns the beat index taken at this edge, or -1
  function int accept(bit tready);
    int taken;
    taken = -1;
    if (tvalid && tready) begin
      taken = beat;
      beats_accepted++;
      beat++;
      if (beat == current.beats) begin
        frames_done++;
      end else begin
        gap_left = current.gap_before[beat];
      end
    end
    return taken;
  endfunction

  // frame that ends with the beat just taken, if any
  function bit frame_ended();
    return current != null && beat == current.beats;
  endfunction

  function void advance(bit in_reset);
    if (in_reset) begin
      clear();
      return;
    end
    if (current != null && beat == current.beats) begin
      current = null;
      if (idle_pct > 0 && $urandom_range(99) < idle_pct) idle_left = $urandom_range(max_idle, 1);
    end
    if (current == null) begin
      if (idle_left > 0) begin
        idle_left--;
        tvalid = 0;
        return;
      end
      if (hold || pending.size() == 0) begin
        tvalid = 0;
        return;
      end
      current = pending.pop_front();
      beat = 0;
      gap_left = 0;
    end
    if (gap_left > 0) begin
      gap_left--;
      tvalid = 0;
      return;
    end
    tvalid = 1;
    tdata = current.data[beat];
    tkeep = current.keep[beat];
    tlast = beat == current.beats - 1;
    tuser = beat == 0 || !junk_user ? current.tuser : s_tuser_t'($urandom);
  endfunction
endclass

class phk_tb_axis_sink;
  int unsigned port;
  bit tready;
  sink_mode_e mode;
  int unsigned ready_pct;
  int unsigned max_low;
  int unsigned low_run;

  // long stalls of a random sink, one every stall_every cycles on average
  int unsigned stall_every;
  int unsigned stall_min;
  int unsigned stall_max;
  int unsigned stall_left;
  longint stalls;

  function new(int unsigned port);
    this.port = port;
    tready = 0;
    mode = SINK_ALWAYS;
    ready_pct = 100;
    max_low = 2;
    low_run = 0;
    stall_every = 0;
    stall_min = 0;
    stall_max = 0;
    stall_left = 0;
    stalls = 0;
  endfunction

  // longest run of cycles without TREADY, plus one, where a stall can follow random low cycles
  function int unsigned drain_interval();
    case (mode)
      SINK_ALWAYS: return 1;
      SINK_DEAD: return 0;
      default: return max_low + (stall_every > 0 ? stall_max : 0) + 1;
    endcase
  endfunction

  // random sinks still raise TREADY within the drain interval
  function void advance();
    case (mode)
      SINK_ALWAYS: tready = 1;
      SINK_DEAD: tready = 0;
      default: begin
        if (stall_left == 0 && stall_every > 0 && $urandom_range(stall_every - 1) == 0) begin
          stall_left = $urandom_range(stall_max, stall_min);
          stalls++;
        end
        if (stall_left > 0) begin
          stall_left--;
          tready = 0;
        end else begin
          tready = low_run >= max_low || $urandom_range(99) < ready_pct;
        end
      end
    endcase
    low_run = tready ? 0 : low_run + 1;
  endfunction
endclass
