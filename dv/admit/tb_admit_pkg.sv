package tb_admit_pkg;
  import phk_pkg::*;

  typedef enum int {
    DECIDE_OPEN,
    DECIDE_ORDERED,
    DECIDE_RESERVED,
    DECIDE_WAIT
  } decision_e;

  // admission rules written from the specification, one flow table per destination and class
  class admit_model;
    int unsigned nodes;
    int unsigned self;
    int unsigned res_flits;
    int unsigned ordered_max;
    int unsigned next_seq[][];
    int unsigned open_count[][];
    int unsigned ordered_count[][];
    int unsigned reserved_count[][];
    longint sent_period[][];
    bit held[];
    int unsigned credits[NUM_VCS];
    int unsigned escape_quiet[NUM_CLASSES];

    function new(int unsigned nodes, int unsigned self, int unsigned ordered_max);
      this.nodes = nodes;
      this.self = self;
      this.res_flits = PAGE_FLITS * res_pages(nodes);
      this.ordered_max = ordered_max;
      next_seq = new[nodes];
      open_count = new[nodes];
      ordered_count = new[nodes];
      reserved_count = new[nodes];
      sent_period = new[nodes];
      held = new[nodes];
      foreach (next_seq[dest]) begin
        next_seq[dest] = new[NUM_CLASSES];
        open_count[dest] = new[NUM_CLASSES];
        ordered_count[dest] = new[NUM_CLASSES];
        reserved_count[dest] = new[NUM_CLASSES];
        sent_period[dest] = new[NUM_CLASSES];
        foreach (next_seq[dest][cls]) begin
          next_seq[dest][cls] = 0;
          open_count[dest][cls] = 0;
          ordered_count[dest][cls] = 0;
          reserved_count[dest][cls] = 0;
          sent_period[dest][cls] = -2;
        end
        held[dest] = 1'b0;
      end
      foreach (credits[vc]) credits[vc] = VC_DEPTH;
      foreach (escape_quiet[cls]) escape_quiet[cls] = 0;
    endfunction

    // idle periods of 8 cycles per node, counted from the cycle after reset, in which now is 0
    function longint period_of(longint cycle);
      return cycle / (8 * nodes);
    endfunction

    // no head of the flow sent in this period or the one before
    function bit idle(int dest, int cls, longint cycle);
      return sent_period[dest][cls] + 1 < period_of(cycle);
    endfunction

    // 64 cycles in a row, each starting with a flit on the escape vc of the class not yet
    // credited, and none credited in it
    function bit escape_stalled(int cls);
      return escape_quiet[cls] >= 64;
    endfunction

    function void count_stall(int unsigned start[NUM_VCS], bit credit_valid, int unsigned credit_vc);
      foreach (escape_quiet[cls]) begin
        int unsigned vc;
        vc = 2 * cls + 1;
        if (start[vc] == VC_DEPTH || (credit_valid && credit_vc == vc)) escape_quiet[cls] = 0;
        else escape_quiet[cls]++;
      end
    endfunction

    function decision_e decide(int dest, int cls, int len, bit waited, longint cycle);
      int unsigned total;
      total = open_count[dest][cls] + ordered_count[dest][cls] + reserved_count[dest][cls];
      if (total == 0 && !waited && (idle(dest, cls, cycle) || escape_stalled(cls))) return DECIDE_OPEN;
      if (open_count[dest][cls] == 0 && reserved_count[dest][cls] == 0
          && ordered_count[dest][cls] < ordered_max)
        return DECIDE_ORDERED;
      // a port holds no reservation for its own traffic
      if (!held[dest] && len <= res_flits && dest != self) return DECIDE_RESERVED;
      return DECIDE_WAIT;
    endfunction

    function int unsigned outstanding(int dest, int cls, mode_e mode);
      case (mode)
        MODE_OPEN: return open_count[dest][cls];
        MODE_ORDERED: return ordered_count[dest][cls];
        default: return reserved_count[dest][cls];
      endcase
    endfunction

    function int unsigned vc_of(decision_e decision, int cls);
      return (decision == DECIDE_ORDERED) ? 2 * cls + 1 : 2 * cls;
    endfunction

    // a head enters either vc of the local link with one credit
    function bit vc_free(decision_e decision, int cls);
      return credits[vc_of(decision, cls)] > 0;
    endfunction

    function void send_head(int dest, int cls, decision_e decision, longint cycle);
      next_seq[dest][cls] = (next_seq[dest][cls] + 1) % (1 << SEQ_W);
      sent_period[dest][cls] = period_of(cycle);
      case (decision)
        DECIDE_OPEN: open_count[dest][cls]++;
        DECIDE_ORDERED: ordered_count[dest][cls]++;
        default: begin
          reserved_count[dest][cls]++;
          held[dest] = 1'b1;
        end
      endcase
    endfunction

    // returns an empty string when the acknowledgement was expected
    function string take_ack(int acker, int cls, mode_e mode, bit sequenced, bit release_ack);
      if (sequenced) begin
        case (mode)
          MODE_OPEN: begin
            if (open_count[acker][cls] == 0) return "open ack with nothing outstanding";
            open_count[acker][cls]--;
          end
          MODE_ORDERED: begin
            if (ordered_count[acker][cls] == 0) return "ordered ack with nothing outstanding";
            ordered_count[acker][cls]--;
          end
          default: begin
            if (reserved_count[acker][cls] == 0) return "reserved ack with nothing outstanding";
            reserved_count[acker][cls]--;
          end
        endcase
      end
      if (release_ack) begin
        if (!held[acker]) return "release without a reservation";
        held[acker] = 1'b0;
      end
      return "";
    endfunction

    function int unsigned dest_outstanding(int dest);
      int unsigned total = 0;
      foreach (open_count[dest][cls]) begin
        total += open_count[dest][cls] + ordered_count[dest][cls] + reserved_count[dest][cls];
      end
      return total;
    endfunction

    function bit quiet();
      foreach (open_count[dest]) begin
        if (held[dest]) return 1'b0;
        foreach (open_count[dest][cls]) begin
          if (open_count[dest][cls] + ordered_count[dest][cls] + reserved_count[dest][cls] != 0)
            return 1'b0;
        end
      end
      foreach (credits[vc]) if (credits[vc] != VC_DEPTH) return 1'b0;
      return 1'b1;
    endfunction
  endclass

  // one packet from the ingress side
  typedef struct {
    int unsigned dest;
    int unsigned cls;
    int unsigned len;
    bit          error_tail;
  } packet_t;

  // protocol error that an unexpected acknowledgement must raise
  typedef struct {
    int unsigned         due;
    logic [DETAIL_W-1:0] detail;
  } report_t;

  // acknowledgement that an egress will send back
  typedef struct {
    int unsigned due;
    int unsigned acker;
    int unsigned cls;
    mode_e       mode;
    ack_kind_e   kind;
  } pending_ack_t;

endpackage
