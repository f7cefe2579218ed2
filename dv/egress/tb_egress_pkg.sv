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
    // a source fault that puts a wrong number on the head, as a distance from the right one,
    // and whether the source's own count then skips past it or stays
    int seq_skip;
    bit seq_keep;
    // the epoch put on the head, or -1 for the present epoch of its flow
    int force_epoch;
    bit epoch;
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
    bit droppable;
    // acknowledgements received, and the wanted flag of the last
    int unsigned acks;
    bit wanted;
    longint ack_cycle;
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
      this.seq_keep = 1'b0;
      this.force_epoch = -1;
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
      this.acks = 0;
      this.ack_cycle = -1;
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

    function int unsigned cost();
      int unsigned pages = (len + PAGE_FLITS - 1) / PAGE_FLITS;
      return (pages < MIN_COST_PAGES) ? MIN_COST_PAGES : pages;
    endfunction

    function string name();
      return $sformatf("src %0d cls %0d seq %0d %s len %0d", src, cls, seq, mode.name(), len);
    endfunction
  endclass

  // Admission of every source towards the port under test with held space, and the delivery
  // and acknowledgement scoreboard. Each source holds its standing share and the pages leased
  // to it, sends a head only into free pages, asks the grant unit ahead of its next packet and
  // gives lease back only with a request, after a wanted acknowledgement or on a recall.
  class tb_model;
    int unsigned nodes;
    int unsigned node_id;
    int unsigned next_seq[MAX_NODES*NUM_CLASSES];
    bit epoch[MAX_NODES*NUM_CLASSES];
    int unsigned outstanding[MAX_NODES*NUM_CLASSES];
    tb_packet flow[MAX_NODES*NUM_CLASSES][$];
    int unsigned delivered_index[MAX_NODES*NUM_CLASSES];
    // a fenced flow, or one reset without the fence, is acknowledged in any order
    bit loose_acks[MAX_NODES*NUM_CLASSES];
    int unsigned share[MAX_NODES];
    int unsigned lease[MAX_NODES];
    int unsigned used[MAX_NODES];
    bit requested[MAX_NODES];
    int unsigned request_need[MAX_NODES];
    int unsigned request_cls[MAX_NODES];
    space_msg_t to_send[$];
    int unsigned errors;
    int unsigned frames_whole;
    int unsigned frames_truncated;
    int unsigned beats_with_data;
    int unsigned acks_seen;
    int unsigned grants_seen;
    int unsigned recalls_seen;
    int unsigned wanted_acks;
    int unsigned requests_sent;
    int unsigned requests_ahead;
    int unsigned lease_most;

    function new(int unsigned nodes, int unsigned node_id);
      this.nodes = nodes;
      this.node_id = node_id;
      errors = 0;
      frames_whole = 0;
      frames_truncated = 0;
      beats_with_data = 0;
      acks_seen = 0;
      grants_seen = 0;
      recalls_seen = 0;
      wanted_acks = 0;
      requests_sent = 0;
      requests_ahead = 0;
      lease_most = 0;
      foreach (next_seq[i]) begin
        next_seq[i] = 0;
        epoch[i] = 1'b0;
        outstanding[i] = 0;
        delivered_index[i] = 0;
        loose_acks[i] = 1'b0;
      end
      for (int s = 0; s < MAX_NODES; s++) begin
        share[s] = (s == node_id) ? OWN_SHARE_PAGES : share_pages(nodes);
        lease[s] = 0;
        used[s] = 0;
        requested[s] = 1'b0;
      end
    endfunction

    function void fail(string reason);
      errors++;
      $display("TEST FAILED: %s", reason);
    endfunction

    static function int unsigned key(int unsigned src, int unsigned cls);
      return src * NUM_CLASSES + cls;
    endfunction

    function int free(int unsigned src);
      return int'(share[src] + lease[src]) - int'(used[src]);
    endfunction

    function void message(int unsigned src, space_kind_e kind, int unsigned cls,
                          int unsigned pages);
      space_msg_t msg;
      msg = '0;
      msg.dest = NODE_W'(node_id);
      msg.origin = NODE_W'(src);
      msg.kind = kind;
      msg.cls = CLASS_W'(cls);
      msg.pages = PAGE_W'(pages);
      to_send.push_back(msg);
    endfunction

    function void give_back(int unsigned src);
      int r = (int'(lease[src]) < free(src)) ? int'(lease[src]) : free(src);
      if (r <= 0) return;
      lease[src] -= r;
      message(src, SPACE_RETURN, 0, r);
    endfunction

    // A request goes out only when none is outstanding and a grant could cover the head. Its
    // return goes first, and the need doubles the holding of a source that keeps running short.
    function void ask(int unsigned src, int unsigned cls, int unsigned cost);
      int pool = int'(pool_pages(nodes));
      int need;
      if (requested[src]) return;
      if (free(src) + pool - int'(lease[src]) < int'(cost)) return;
      give_back(src);
      need = int'(share[src] + lease[src]);
      if (int'(cost) - free(src) > need) need = int'(cost) - free(src);
      if (need > MAX_COST_PAGES) need = MAX_COST_PAGES;
      if (need > pool - int'(lease[src])) need = pool - int'(lease[src]);
      if (need <= 0) return;
      requested[src] = 1'b1;
      request_need[src] = need;
      request_cls[src] = cls;
      requests_sent++;
      message(src, SPACE_REQUEST, cls, need);
    endfunction

    // a head is sent when its source has free pages for it, and otherwise asks for them
    function bit admit(tb_packet p);
      if (free(p.src) >= int'(p.cost())) return 1'b1;
      ask(p.src, p.cls, p.cost());
      return 1'b0;
    endfunction

    // a sent head that leaves less than its own cost free asks ahead of the next packet
    function void send(tb_packet p, longint now);
      int unsigned k = key(p.src, p.cls);
      p.mode = (outstanding[k] == 0) ? MODE_OPEN : MODE_ORDERED;
      p.seq = (next_seq[k] + p.seq_skip) % (1 << SEQ_W);
      if (!p.seq_keep) next_seq[k] = (p.seq + 1) % (1 << SEQ_W);
      p.epoch = (p.force_epoch >= 0) ? p.force_epoch[0] : epoch[k];
      p.sent_cycle = now;
      outstanding[k]++;
      used[p.src] += p.cost();
      flow[k].push_back(p);
      if (free(p.src) < int'(p.cost()) && !requested[p.src]) begin
        ask(p.src, p.cls, p.cost());
        if (requested[p.src]) requests_ahead++;
      end
    endfunction

    // Exactly one acknowledgement per packet, for the oldest packet of its flow not yet
    // acknowledged, once its head has landed, with the cost and class of that packet.
    function void space(space_msg_t msg, longint now);
      int unsigned k;
      int unsigned src;
      tb_packet p;
      if (msg.origin != NODE_W'(node_id)) fail($sformatf("message names origin %0d", msg.origin));
      if (msg.dest >= nodes) begin
        fail($sformatf("message to node %0d outside the mesh", msg.dest));
        return;
      end
      src = msg.dest;
      if (msg.kind == SPACE_GRANT) begin
        grants_seen++;
        if (msg.wanted) fail("grant with the wanted flag");
        if (!requested[src]) begin
          fail($sformatf("grant to source %0d without a request", src));
          return;
        end
        if (msg.pages != request_need[src] || msg.cls != request_cls[src])
          fail($sformatf("grant of %0d pages class %0d to source %0d, asked %0d class %0d",
                         msg.pages, msg.cls, src, request_need[src], request_cls[src]));
        lease[src] += msg.pages;
        requested[src] = 1'b0;
        if (lease[src] > pool_pages(nodes))
          fail($sformatf("source %0d leases %0d pages", src, lease[src]));
        if (lease[src] > lease_most) lease_most = lease[src];
        return;
      end
      if (msg.kind == SPACE_RECALL) begin
        recalls_seen++;
        if (msg.pages != 0 || msg.cls != 0 || msg.wanted)
          fail($sformatf("recall with pages %0d cls %0d wanted %0d", msg.pages, msg.cls,
                         msg.wanted));
        give_back(src);
        return;
      end
      if (msg.kind != SPACE_ACK) begin
        fail($sformatf("egress sent a %s", msg.kind.name()));
        return;
      end
      acks_seen++;
      if (msg.wanted) wanted_acks++;
      k = key(src, msg.cls);
      // The acknowledgements of a flow come in sequence order except where discard or a fence
      // retires a later packet at its decision before an earlier one leaves the reader, so the
      // oldest landed packet with the cost named is taken.
      p = null;
      foreach (flow[k][i]) begin
        if (flow[k][i].acks == 0 && flow[k][i].cost() == msg.pages && flow[k][i].head_cycle >= 0)
        begin
          p = flow[k][i];
          break;
        end
      end
      if (p == null) begin
        foreach (flow[k][i]) begin
          if (flow[k][i].acks == 0) begin
            p = flow[k][i];
            break;
          end
        end
      end
      if (p == null) begin
        fail($sformatf("ack for src %0d cls %0d with nothing outstanding", src, msg.cls));
        return;
      end
      if (msg.pages != p.cost())
        fail($sformatf("ack of %0d pages for %s", msg.pages, p.name()));
      if (p.head_cycle < 0) fail($sformatf("ack before the head of %s landed", p.name()));
      p.acks++;
      p.wanted = msg.wanted;
      p.ack_cycle = now;
      outstanding[k]--;
      if (used[src] < msg.pages) fail($sformatf("ack frees more pages than source %0d used", src));
      else used[src] -= msg.pages;
      if (msg.wanted) give_back(src);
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

    // at the end every packet is finished and acknowledged once, and no space is used
    function void close();
      foreach (flow[k]) begin
        foreach (flow[k][i]) begin
          tb_packet p = flow[k][i];
          if (p.outcome == OUT_PENDING) begin
            if (p.droppable || p.error_tail) p.outcome = OUT_DROPPED;
            else fail($sformatf("%s never delivered", p.name()));
          end
          if (p.acks != 1) fail($sformatf("%s acknowledged %0d times", p.name(), p.acks));
        end
        if (outstanding[k] != 0) fail($sformatf("flow %0d still has packets outstanding", k));
      end
      for (int s = 0; s < nodes; s++) begin
        if (used[s] != 0) fail($sformatf("source %0d still uses %0d pages", s, used[s]));
      end
    endfunction

    function int unsigned packets();
      int unsigned total = 0;
      foreach (flow[k]) total += flow[k].size();
      return total;
    endfunction
  endclass

endpackage
