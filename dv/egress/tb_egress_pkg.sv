package tb_egress_pkg;
  import phk_pkg::*;

  typedef enum int {
    OUT_PENDING,
    OUT_DELIVERED,
    OUT_ERROR_DELIVERED,
    OUT_TRUNCATED,
    OUT_DROPPED
  } outcome_e;

  // one packet as the admission unit of its source would send it
  class tb_packet;
    int unsigned src;
    int unsigned cls;
    int unsigned seq;
    // a source fault that puts a wrong number on the head, as a distance from the right one
    int seq_skip;
    mode_e mode;
    int unsigned len;
    int unsigned flits;
    bit error_tail;
    int unsigned last_bytes;
    logic [DATA_W-1:0] data[$];
    int force_mode;
    int force_escape;
    longint earliest;
    longint tail_earliest;
    int delay;
    longint arrival;
    int unsigned vc;
    longint sent_cycle;
    longint head_cycle;
    longint tail_cycle;
    longint first_beat_cycle;
    longint last_beat_cycle;
    bit sequenced;
    bit released;
    bit droppable;
    // acknowledgement kinds in arrival order: S sequenced, R release, B both
    string acks;
    outcome_e outcome;
    // a poisoned packet is delivered error-marked, with the data of its bad flit unchecked
    bit poisoned;
    int bad_index;
    int poison_at;
    int link_double_at;

    function new(int unsigned src, int unsigned cls, int unsigned len);
      this.src = src;
      this.cls = cls;
      this.len = len;
      this.flits = len;
      this.error_tail = 1'b0;
      this.seq_skip = 0;
      this.force_mode = -1;
      this.force_escape = -1;
      this.earliest = 0;
      this.tail_earliest = 0;
      this.delay = -1;
      this.head_cycle = -1;
      this.tail_cycle = -1;
      this.first_beat_cycle = -1;
      this.last_beat_cycle = -1;
      this.outcome = OUT_PENDING;
      this.acks = "";
      this.last_bytes = $urandom_range(32, 1);
      this.poisoned = 1'b0;
      this.bad_index = -1;
      this.poison_at = -1;
      this.link_double_at = -1;
    endfunction

    function void fill();
      data.delete();
      for (int unsigned i = 0; i < flits; i++) begin
        logic [DATA_W-1:0] word;
        for (int w = 0; w < DATA_W / 32; w++) word[32*w+:32] = $urandom();
        if (i == flits - 1) begin
          for (int b = last_bytes; b < KEEP_W; b++) word[8*b+:8] = 8'h00;
        end
        data.push_back(word);
      end
    endfunction

    function int unsigned bytes_of(int unsigned index);
      return (index == flits - 1) ? last_bytes : KEEP_W;
    endfunction

    function string name();
      return $sformatf("src %0d cls %0d seq %0d %s len %0d", src, cls, seq, mode.name(), len);
    endfunction
  endclass

  // admission rules of every source towards the port under test, and the delivery scoreboard
  class tb_model;
    int unsigned nodes;
    int unsigned node_id;
    int unsigned res_flits;
    int unsigned next_seq[MAX_NODES*NUM_CLASSES];
    int unsigned open_out[MAX_NODES*NUM_CLASSES];
    int unsigned ordered_out[MAX_NODES*NUM_CLASSES];
    int unsigned reserved_out[MAX_NODES*NUM_CLASSES];
    tb_packet reservation[MAX_NODES];
    tb_packet flow[MAX_NODES*NUM_CLASSES][$];
    int unsigned delivered_index[MAX_NODES*NUM_CLASSES];
    int unsigned sequenced_index[MAX_NODES*NUM_CLASSES];
    // a fenced flow is acknowledged as its packets are retired, in any order across modes
    bit loose_acks[MAX_NODES*NUM_CLASSES];
    int unsigned errors;
    int unsigned frames_whole;
    int unsigned frames_truncated;
    int unsigned beats_with_data;
    int unsigned acks_seen;

    function new(int unsigned nodes, int unsigned node_id);
      this.nodes = nodes;
      this.node_id = node_id;
      this.res_flits = PAGE_FLITS * res_pages(nodes);
      errors = 0;
      frames_whole = 0;
      frames_truncated = 0;
      beats_with_data = 0;
      acks_seen = 0;
      foreach (next_seq[i]) begin
        next_seq[i] = 0;
        open_out[i] = 0;
        ordered_out[i] = 0;
        reserved_out[i] = 0;
        delivered_index[i] = 0;
        sequenced_index[i] = 0;
        loose_acks[i] = 1'b0;
      end
      foreach (reservation[i]) reservation[i] = null;
    endfunction

    function void fail(string reason);
      errors++;
      $display("TEST FAILED: %s", reason);
    endfunction

    static function int unsigned key(int unsigned src, int unsigned cls);
      return src * NUM_CLASSES + cls;
    endfunction

    // mode the admission unit would choose, or -1 to wait
    function int choose(tb_packet p, bit waited);
      int unsigned k = key(p.src, p.cls);
      bit res_ok = (reservation[p.src] == null) && (p.len <= res_flits) && (p.src != node_id);
      if (!waited && open_out[k] == 0 && ordered_out[k] == 0 && reserved_out[k] == 0)
        return MODE_OPEN;
      if (open_out[k] == 0 && reserved_out[k] == 0) return MODE_ORDERED;
      if (res_ok) return MODE_RESERVED;
      return -1;
    endfunction

    function bit legal(tb_packet p, mode_e mode, bit waited);
      int unsigned k = key(p.src, p.cls);
      case (mode)
        MODE_OPEN:
        return !waited && open_out[k] == 0 && ordered_out[k] == 0 && reserved_out[k] == 0;
        MODE_ORDERED: return open_out[k] == 0 && reserved_out[k] == 0;
        default: return (reservation[p.src] == null) && (p.len <= res_flits) && (p.src != node_id);
      endcase
    endfunction

    function void send(tb_packet p, mode_e mode, longint now);
      int unsigned k = key(p.src, p.cls);
      p.mode = mode;
      p.seq = (next_seq[k] + p.seq_skip) % (1 << SEQ_W);
      next_seq[k] = (p.seq + 1) % (1 << SEQ_W);
      p.sent_cycle = now;
      case (mode)
        MODE_OPEN: open_out[k]++;
        MODE_ORDERED: ordered_out[k]++;
        default: begin
          reserved_out[k]++;
          reservation[p.src] = p;
        end
      endcase
      flow[k].push_back(p);
    endfunction

    function void ack(ack_msg_t msg, longint now);
      int unsigned k;
      tb_packet p;
      acks_seen++;
      if (msg.acker != NODE_W'(node_id)) fail($sformatf("ack names acker %0d", msg.acker));
      if (msg.dest >= nodes) begin
        fail($sformatf("ack to node %0d outside the mesh", msg.dest));
        return;
      end
      k = key(msg.dest, msg.cls);
      if (msg.kind == ACK_SEQUENCED || msg.kind == ACK_BOTH) begin
        if (sequenced_index[k] >= flow[k].size()) begin
          fail($sformatf(
               "sequenced ack for src %0d cls %0d with nothing outstanding", msg.dest, msg.cls));
          return;
        end
        p = flow[k][sequenced_index[k]];
        if (loose_acks[k]) begin
          for (int i = sequenced_index[k]; i < flow[k].size(); i++) begin
            if (!flow[k][i].sequenced && flow[k][i].mode == msg.mode) begin
              p = flow[k][i];
              break;
            end
          end
        end
        if (p.mode != msg.mode)
          fail($sformatf("sequenced ack mode %s for %s", msg.mode.name(), p.name()));
        if (p.head_cycle < 0)
          fail($sformatf("sequenced ack before the head of %s landed", p.name()));
        p.sequenced = 1'b1;
        while (sequenced_index[k] < flow[k].size() && flow[k][sequenced_index[k]].sequenced)
          sequenced_index[k]++;
        p.acks = {p.acks, (msg.kind == ACK_BOTH) ? "B" : "S"};
        case (p.mode)
          MODE_OPEN: open_out[k]--;
          MODE_ORDERED: ordered_out[k]--;
          default: reserved_out[k]--;
        endcase
      end
      if (msg.kind == ACK_RELEASE || msg.kind == ACK_BOTH) begin
        p = reservation[msg.dest];
        if (msg.mode != MODE_RESERVED) fail("release ack without reserved mode");
        if (p == null) begin
          fail($sformatf("release ack for src %0d without a reservation", msg.dest));
          return;
        end
        if (p.cls != msg.cls) fail($sformatf("release ack class %0d for %s", msg.cls, p.name()));
        if (!p.sequenced) fail($sformatf("release before sequencing of %s", p.name()));
        if (p.tail_cycle < 0 && !p.droppable && !p.error_tail)
          fail($sformatf("release before the tail of %s landed", p.name()));
        p.released = 1'b1;
        if (msg.kind == ACK_RELEASE) p.acks = {p.acks, "R"};
        reservation[msg.dest] = null;
      end
      if (msg.kind == ACK_NONE) fail("ack of kind none");
    endfunction

    // a delivered frame must be the next undelivered packet of its flow
    function void frame(int unsigned src, int unsigned cls, bit error, logic [DATA_W-1:0] beats[$],
                        int unsigned bytes[$], longint first_cycle, longint last_cycle);
      int unsigned k;
      tb_packet p;
      bit closed;
      int unsigned data_beats;
      if (src >= nodes || cls >= NUM_CLASSES) begin
        fail($sformatf("frame with tuser src %0d cls %0d", src, cls));
        return;
      end
      k = key(src, cls);
      closed = (bytes[bytes.size()-1] == 0);
      data_beats = closed ? bytes.size() - 1 : bytes.size();
      if (closed && !error) fail("closing beat without the error flag");
      beats_with_data += data_beats;
      if (data_beats == 0) begin
        fail($sformatf("frame of src %0d cls %0d without data", src, cls));
        return;
      end
      while (1) begin
        if (delivered_index[k] >= flow[k].size()) begin
          fail($sformatf("frame of src %0d cls %0d matches no packet sent", src, cls));
          return;
        end
        p = flow[k][delivered_index[k]];
        delivered_index[k]++;
        if (p.data[0] == beats[0]) break;
        if (!p.droppable && !p.error_tail) begin
          fail($sformatf("%s lost or reordered", p.name()));
        end
        p.outcome = OUT_DROPPED;
      end
      p.first_beat_cycle = first_cycle;
      p.last_beat_cycle = last_cycle;
      if (data_beats > p.flits) begin
        fail($sformatf("%s delivered with %0d beats", p.name(), data_beats));
        return;
      end
      for (int unsigned i = 0; i < data_beats; i++) begin
        if (beats[i] !== p.data[i] && int'(i) != p.bad_index)
          fail($sformatf("%s beat %0d data differs", p.name(), i));
        if (!closed && bytes[i] != p.bytes_of(i))
          fail($sformatf("%s beat %0d carries %0d bytes", p.name(), i, bytes[i]));
      end
      if (closed) begin
        if (!p.droppable) fail($sformatf("%s truncated outside discard", p.name()));
        p.outcome = OUT_TRUNCATED;
        frames_truncated++;
      end else begin
        if (data_beats != p.flits)
          fail($sformatf("%s delivered with %0d of %0d beats", p.name(), data_beats, p.flits));
        if (error != (p.error_tail || p.poisoned))
          fail($sformatf("%s delivered with error flag %0d", p.name(), error));
        p.outcome = error ? OUT_ERROR_DELIVERED : OUT_DELIVERED;
        frames_whole++;
      end
    endfunction

    // at the end every packet is finished, sequenced and released
    function void close();
      foreach (flow[k]) begin
        foreach (flow[k][i]) begin
          tb_packet p = flow[k][i];
          if (p.outcome == OUT_PENDING) begin
            if (p.droppable || p.error_tail) p.outcome = OUT_DROPPED;
            else fail($sformatf("%s never delivered", p.name()));
          end
          if (!p.sequenced) fail($sformatf("%s never sequenced", p.name()));
          if (p.mode == MODE_RESERVED && !p.released)
            fail($sformatf("%s never released", p.name()));
        end
        if (open_out[k] != 0 || ordered_out[k] != 0 || reserved_out[k] != 0)
          fail($sformatf("flow %0d still has packets outstanding", k));
      end
    endfunction

    function int unsigned packets();
      int unsigned total = 0;
      foreach (flow[k]) total += flow[k].size();
      return total;
    endfunction
  endclass

endpackage
