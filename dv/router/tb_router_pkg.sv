package tb_router_pkg;
  import phk_pkg::*;

  localparam int MESH_X = 4;
  localparam int MESH_Y = 4;
  localparam int NODE_ID = 5;
  localparam int HERE_X = NODE_ID % MESH_X;
  localparam int HERE_Y = NODE_ID / MESH_X;
`ifdef TB_SMALL
  localparam int CLASSES = 1;
  localparam int DEPTH = 2;
`else
  localparam int CLASSES = NUM_CLASSES;
  localparam int DEPTH = VC_DEPTH;
`endif
  localparam int VCS = 2 * CLASSES;
  localparam int PORTS = NUM_PORTS;

  typedef enum int {
    INJECT_NONE,
    INJECT_PAYLOAD_SINGLE,
    INJECT_PAYLOAD_DOUBLE,
    INJECT_CTRL_SINGLE,
    INJECT_CTRL_A_DOUBLE,
    INJECT_CTRL_B_DOUBLE,
    INJECT_HDR_SINGLE,
    INJECT_HDR_A_DOUBLE,
    INJECT_HDR_B_DOUBLE,
    INJECT_CTRL_B_SINGLE,
    INJECT_HDR_B_SINGLE,
    INJECT_POISONED_SINGLE,
    INJECT_POISONED_DOUBLE
  } inject_e;

  // age rule: 16-cycle epochs, a 12-bit birth epoch charged 2 epochs per hop, levels up
  // to 2047 and 0 in the top BAND_EPOCHS of the range
  localparam int EPOCHS = 4096;
  localparam int BAND_EPOCHS = 128;
  localparam int ZERO_FROM = EPOCHS - BAND_EPOCHS;
  localparam int ZERO_FROM_CYCLES = ZERO_FROM * 16;

  function automatic int rule_birth(int time_value, int hops);
    return (time_value / 16 + 2 * hops) % 4096;
  endfunction

  // the earlier of two epochs, in the modular sense
  function automatic int node_distance(int first, int second);
    int dx = first % MESH_X - second % MESH_X;
    int dy = first / MESH_X - second / MESH_X;
    return (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
  endfunction

  function automatic int neighbour_node(int port);
    case (port)
      PORT_EAST:  return NODE_ID + 1;
      PORT_WEST:  return NODE_ID - 1;
      PORT_NORTH: return NODE_ID + MESH_X;
      PORT_SOUTH: return NODE_ID - MESH_X;
      default:    return NODE_ID;
    endcase
  endfunction

  // birth on an escape vc of a network port with the fairness rule on: a charged birth 1 to
  // 64 epochs after the bound is replaced by the bound
  function automatic int rule_clamp(int send_now, int birth_epoch, int src, int port);
    int limit;
    int charged;
    int past;
    limit = (send_now / 16 + 2 * node_distance(src, neighbour_node(port))) % EPOCHS;
    charged = (birth_epoch + 2) % EPOCHS;
    past = ((charged - limit) % EPOCHS + EPOCHS) % EPOCHS;
    return (past >= 1 && past <= 64) ? limit : charged;
  endfunction

  function automatic int rule_level(int link_now, int birth_epoch);
    int elapsed;
    elapsed = ((link_now / 16 - birth_epoch) % 4096 + 4096) % 4096;
    if (elapsed >= ZERO_FROM) return 0;
    return (elapsed > 2047) ? 2047 : elapsed;
  endfunction

  function automatic bit rule_top(int time_value, int birth_epoch);
    int elapsed;
    elapsed = ((time_value / 16 - birth_epoch) % 4096 + 4096) % 4096;
    return elapsed >= 2047 && elapsed < ZERO_FROM;
  endfunction

  // A head that was at level 2047 at the front is sent with a stand-in birth. Without the
  // front arrival cycle the form is fixed only when the head read 2047 at both possible
  // grant cycles (3 or 2 cycles before the link) or never between arrival and grant.
  function automatic void rule_head_form(int link_now, int arrive_span, int birth_epoch,
                                         output bit top_required, output bit top_allowed);
    int link_time;
    int first_epoch;
    int last_epoch;
    link_time = link_now + 65536 * 16;
    top_required = rule_top(link_time - 3, birth_epoch) && rule_top(link_time - 2, birth_epoch);
    top_allowed = 0;
    first_epoch = (link_time - arrive_span) / 16;
    last_epoch = (link_time - 2) / 16;
    if (last_epoch - first_epoch >= 4096) first_epoch = last_epoch - 4095;
    for (int epoch = first_epoch; epoch <= last_epoch; epoch++) begin
      if (rule_top(epoch * 16, birth_epoch)) top_allowed = 1;
    end
  endfunction

  // reference secded, written from the code definition: the hamming bits are the xor of
  // the positions of the set data bits, data sit at the positions that are not powers of
  // two and the overall parity is on top
  function automatic logic [511:0] secded_encode(logic [511:0] data, int data_bits);
    logic [511:0] code;
    logic [15:0] hamming;
    int hamming_bits;
    int position;
    hamming_bits = secded_check_w(data_bits) - 1;
    hamming = '0;
    position = 2;
    for (int i = 0; i < data_bits; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      if (data[i]) hamming ^= 16'(position);
    end
    code = '0;
    for (int i = 0; i < data_bits; i++) code[i] = data[i];
    for (int i = 0; i < hamming_bits; i++) code[data_bits+i] = hamming[i];
    code[data_bits+hamming_bits] = ^{code};
    return code;
  endfunction

  function automatic ctrl_code_t encode_ctrl(ctrl_t ctrl);
    return ctrl_code_t'(secded_encode(512'(ctrl), CTRL_W));
  endfunction

  function automatic header_code_t encode_header(header_t header);
    return header_code_t'(secded_encode(512'(header), HEADER_W));
  endfunction

  function automatic payload_code_t encode_payload(payload_t payload);
    return payload_code_t'(secded_encode(512'(payload), PAYLOAD_W));
  endfunction

  function automatic dir_e direction(int target, int position);
    if (target > position) return DIR_PLUS;
    if (target < position) return DIR_MINUS;
    return DIR_NONE;
  endfunction

  // route of a packet to dest as seen at the node (x, y)
  function automatic route_t route_at(int dest, int x, int y);
    route_t route;
    route.dx = direction(dest % MESH_X, x);
    route.dy = direction(dest / MESH_X, y);
    return route;
  endfunction

  function automatic route_t route_after(int dest, int port);
    case (port)
      PORT_EAST:  return route_at(dest, HERE_X + 1, HERE_Y);
      PORT_WEST:  return route_at(dest, HERE_X - 1, HERE_Y);
      PORT_NORTH: return route_at(dest, HERE_X, HERE_Y + 1);
      PORT_SOUTH: return route_at(dest, HERE_X, HERE_Y - 1);
      default:    return '{dx: DIR_NONE, dy: DIR_NONE};
    endcase
  endfunction

  function automatic int xy_port_of(int dest);
    int x = dest % MESH_X;
    int y = dest / MESH_X;
    if (x > HERE_X) return PORT_EAST;
    if (x < HERE_X) return PORT_WEST;
    if (y > HERE_Y) return PORT_NORTH;
    if (y < HERE_Y) return PORT_SOUTH;
    return PORT_LOCAL;
  endfunction

  function automatic bit productive(int dest, int port);
    int x = dest % MESH_X;
    int y = dest / MESH_X;
    case (port)
      PORT_EAST:  return x > HERE_X;
      PORT_WEST:  return x < HERE_X;
      PORT_NORTH: return y > HERE_Y;
      PORT_SOUTH: return y < HERE_Y;
      default:    return x == HERE_X && y == HERE_Y;
    endcase
  endfunction

  class tb_packet;
    rand int unsigned dest_x;
    rand int unsigned dest_y;
    rand int unsigned cls;
    rand mode_e mode;
    rand bit epoch;
    rand int unsigned len;
    rand bit on_escape;
    rand bit error_tail;

    int in_port;
    int id;
    int src_node;
    int dest;
    int vc;
    logic [TIME_W-1:0] birth;
    int release_cycle;
    int head_sent_cycle;
    int head_out_cycle;
    flit_t head_out;
    bit stand_in_out;
    int out_port;
    int out_vc;
    int received;
    int max_len;
    flit_t clean[$];
    flit_t driven[$];
    bit poisoned[$];
    inject_e injected[$];

    constraint dest_c {
      dest_x < MESH_X;
      dest_y < MESH_Y;
      // minimal paths only, so no packet turns back towards where it came from
      (in_port == PORT_WEST) -> dest_x >= HERE_X;
      (in_port == PORT_EAST) -> dest_x <= HERE_X;
      (in_port == PORT_SOUTH) -> dest_y >= HERE_Y;
      (in_port == PORT_NORTH) -> dest_y <= HERE_Y;
    }
    constraint cls_c {cls < CLASSES;}
    constraint len_c {
      len inside {[1 : max_len]};
      len dist {
        1 := 2,
        [2 : 4] := 3,
        [5 : max_len] := 5
      };
    }
    constraint mode_c {
      mode dist {
        MODE_OPEN := 7,
        MODE_ORDERED := 3
      };
    }
    constraint error_c {
      error_tail dist {
        0 := 9,
        1 := 1
      };
    }

    function new(int in_port, int id, int max_len = 20);
      this.in_port = in_port;
      this.id = id;
      this.max_len = max_len;
      src_node = -1;
      head_sent_cycle = -1;
      head_out_cycle = -1;
      out_port = -1;
      out_vc = -1;
      received = 0;
    endfunction

    function header_t header(int port_after = -1);
      header_t h;
      h.dest  = NODE_W'(dest);
      h.src   = NODE_W'((src_node >= 0) ? src_node : (id * 7) % (MESH_X * MESH_Y));
      h.cls   = CLASS_W'(cls);
      h.seq   = SEQ_W'(id);
      h.len   = LEN_W'(len);
      h.epoch = epoch;
      h.mode  = mode;
      h.route = (port_after < 0) ? route_at(dest, HERE_X, HERE_Y) : route_after(dest, port_after);
      return h;
    endfunction

    // flits as sent, with data tagged by packet id and flit index
    function void build();
      dest = int'(dest_y) * MESH_X + int'(dest_x);
      if (mode == MODE_ORDERED) on_escape = 1'b1;
      vc = 2 * int'(cls) + int'(on_escape);
      clean.delete();
      driven.delete();
      poisoned.delete();
      injected.delete();
      for (int index = 0; index < int'(len); index++) begin
        flit_t flit;
        ctrl_t ctrl;
        payload_t payload;
        ctrl.ftype  = flit_type_e'({index == int'(len) - 1, index == 0});
        ctrl.poison = 1'b0;
        ctrl.error  = error_tail && (index == int'(len) - 1);
        for (int word = 0; word < DATA_W / 32; word++) payload.data[32*word+:32] = $urandom;
        payload.data[31:0] = 32'(id);
        payload.data[47:32] = 16'(index);
        payload.bytes = (index == int'(len) - 1) ? BYTES_W'(1 + $urandom_range(0, 31)) :
            BYTES_W'(32);
        flit.ctrl_a = encode_ctrl(ctrl);
        flit.ctrl_b = flit.ctrl_a;
        flit.hdr_a = (index == 0) ? encode_header(header()) : '0;
        flit.hdr_b = flit.hdr_a;
        flit.birth = time_epoch(birth);
        flit.level = '0;
        flit.payload = encode_payload(payload);
        clean.push_back(flit);
        driven.push_back(flit);
        poisoned.push_back(1'b0);
        injected.push_back(INJECT_NONE);
      end
    endfunction

    // bit errors on the link into the router
    function void inject(int index, inject_e kind);
      int first;
      int second;
      injected[index] = kind;
      case (kind)
        INJECT_PAYLOAD_SINGLE: begin
          first = $urandom_range(0, PAYLOAD_CODE_W - 1);
          driven[index].payload[first] ^= 1'b1;
        end
        INJECT_PAYLOAD_DOUBLE: begin
          // the packet tag in the low 48 data bits is left intact
          first  = $urandom_range(48, PAYLOAD_CODE_W - 1);
          second = $urandom_range(48, PAYLOAD_CODE_W - 2);
          if (second >= first) second++;
          driven[index].payload[first] ^= 1'b1;
          driven[index].payload[second] ^= 1'b1;
          poisoned[index] = 1'b1;
        end
        INJECT_CTRL_SINGLE: begin
          first = $urandom_range(0, CTRL_CODE_W - 1);
          driven[index].ctrl_a[first] ^= 1'b1;
        end
        INJECT_CTRL_A_DOUBLE, INJECT_CTRL_B_DOUBLE: begin
          first  = $urandom_range(0, CTRL_CODE_W - 1);
          second = $urandom_range(0, CTRL_CODE_W - 2);
          if (second >= first) second++;
          if (kind == INJECT_CTRL_A_DOUBLE) begin
            driven[index].ctrl_a[first] ^= 1'b1;
            driven[index].ctrl_a[second] ^= 1'b1;
          end else begin
            driven[index].ctrl_b[first] ^= 1'b1;
            driven[index].ctrl_b[second] ^= 1'b1;
          end
        end
        INJECT_HDR_SINGLE: begin
          first = $urandom_range(0, HEADER_CODE_W - 1);
          driven[index].hdr_a[first] ^= 1'b1;
        end
        INJECT_CTRL_B_SINGLE: begin
          first = $urandom_range(0, CTRL_CODE_W - 1);
          driven[index].ctrl_b[first] ^= 1'b1;
        end
        INJECT_HDR_B_SINGLE: begin
          first = $urandom_range(0, HEADER_CODE_W - 1);
          driven[index].hdr_b[first] ^= 1'b1;
        end
        // flits poisoned upstream, with the payload error that poisoned them or a new one
        INJECT_POISONED_SINGLE, INJECT_POISONED_DOUBLE: begin
          ctrl_t ctrl;
          ctrl = ctrl_t'(driven[index].ctrl_a[CTRL_W-1:0]);
          ctrl.poison = 1'b1;
          driven[index].ctrl_a = encode_ctrl(ctrl);
          driven[index].ctrl_b = driven[index].ctrl_a;
          first = $urandom_range(48, PAYLOAD_CODE_W - 1);
          driven[index].payload[first] ^= 1'b1;
          if (kind == INJECT_POISONED_DOUBLE) begin
            second = $urandom_range(48, PAYLOAD_CODE_W - 2);
            if (second >= first) second++;
            driven[index].payload[second] ^= 1'b1;
          end
          poisoned[index] = 1'b1;
        end
        INJECT_HDR_A_DOUBLE, INJECT_HDR_B_DOUBLE: begin
          first  = $urandom_range(0, HEADER_CODE_W - 1);
          second = $urandom_range(0, HEADER_CODE_W - 2);
          if (second >= first) second++;
          if (kind == INJECT_HDR_A_DOUBLE) begin
            driven[index].hdr_a[first] ^= 1'b1;
            driven[index].hdr_a[second] ^= 1'b1;
          end else begin
            driven[index].hdr_b[first] ^= 1'b1;
            driven[index].hdr_b[second] ^= 1'b1;
          end
        end
        default: ;
      endcase
    endfunction

    // what the router must put on output port out_port
    function flit_t expected(int index, int port);
      flit_t flit;
      ctrl_t ctrl;
      flit = clean[index];
      if (poisoned[index]) begin
        ctrl = ctrl_t'(flit.ctrl_a[CTRL_W-1:0]);
        ctrl.poison = 1'b1;
        flit.ctrl_a = encode_ctrl(ctrl);
        flit.ctrl_b = flit.ctrl_a;
      end
      if (index == 0) begin
        flit.hdr_a = encode_header(header(port));
        flit.hdr_b = flit.hdr_a;
      end
      return flit;
    endfunction
  endclass

  // Upstream model: obeys credits and never interleaves. A router keeps its adaptive
  // output vcs atomic, while the admission unit on the local link sends a head into
  // either vc as soon as it has one credit.
  class tb_sender;
    int port;
    int credits[VCS];
    bit in_packet[VCS];
    int next_flit[VCS];
    tb_packet queue[VCS][$];
    int idle_percent;
    int max_held;
    int sent_flits;
    int credit_errors;
    tb_packet last_packet;
    int last_index;
    bit atomic_adaptive;
    int tail_cycle[VCS];
    int heads_behind_tail;
    int heads_on_one_credit;

    function new(int port);
      this.port = port;
      for (int vc = 0; vc < VCS; vc++) begin
        credits[vc] = DEPTH;
        in_packet[vc] = 0;
        next_flit[vc] = 0;
        tail_cycle[vc] = -2;
      end
      idle_percent = 0;
      max_held = DEPTH;
      sent_flits = 0;
      credit_errors = 0;
      atomic_adaptive = port != PORT_LOCAL;
      heads_behind_tail = 0;
      heads_on_one_credit = 0;
    endfunction

    function void add(tb_packet packet);
      queue[packet.vc].push_back(packet);
    endfunction

    function void credit(int vc);
      if (vc >= VCS || credits[vc] >= DEPTH) begin
        credit_errors++;
        $display("TB ERROR: port %0d extra credit on vc %0d", port, vc);
      end else begin
        credits[vc]++;
      end
    endfunction

    function bit busy();
      for (int vc = 0; vc < VCS; vc++) if (queue[vc].size() != 0) return 1;
      return 0;
    endfunction

    // an upstream router reset together with this one
    function void reset();
      for (int vc = 0; vc < VCS; vc++) begin
        queue[vc].delete();
        credits[vc] = DEPTH;
        in_packet[vc] = 0;
        next_flit[vc] = 0;
        tail_cycle[vc] = -2;
      end
    endfunction

    function bit step(int cycle, output logic [VC_W-1:0] vc_out, output flit_t flit_out);
      int ready[$];
      int vc;
      tb_packet packet;
      for (int v = 0; v < VCS; v++) begin
        if (queue[v].size() == 0) continue;
        if (queue[v][0].release_cycle > cycle) continue;
        if (DEPTH - credits[v] >= max_held) continue;
        if (in_packet[v]) begin
          if (credits[v] > 0) ready.push_back(v);
        end else if ((v % 2 == 0 && atomic_adaptive) ? credits[v] == DEPTH : credits[v] > 0) begin
          ready.push_back(v);
        end
      end
      if (ready.size() == 0) return 0;
      if ($urandom_range(0, 99) < idle_percent) return 0;
      vc = ready[$urandom_range(0, ready.size()-1)];
      packet = queue[vc][0];
      vc_out = VC_W'(vc);
      flit_out = packet.driven[next_flit[vc]];
      last_packet = packet;
      last_index = next_flit[vc];
      if (next_flit[vc] == 0) begin
        packet.head_sent_cycle = cycle;
        if (vc % 2 == 0 && tail_cycle[vc] == cycle - 1 && credits[vc] < DEPTH) heads_behind_tail++;
        if (vc % 2 == 0 && credits[vc] == 1) heads_on_one_credit++;
      end
      if (next_flit[vc] == int'(packet.len) - 1) tail_cycle[vc] = cycle;
      credits[vc]--;
      sent_flits++;
      next_flit[vc]++;
      in_packet[vc] = 1;
      if (next_flit[vc] == int'(packet.len)) begin
        void'(queue[vc].pop_front());
        next_flit[vc] = 0;
        in_packet[vc] = 0;
      end
      return 1;
    endfunction
  endclass

  // downstream router model: returns one credit per flit after a random delay
  class tb_receiver;
    int port;
    int delay_min;
    int delay_max;
    bit hold;
    int outstanding[VCS];
    int due_cycle[$];
    int due_vc[$];

    function new(int port);
      this.port = port;
      delay_min = 0;
      delay_max = 0;
      hold = 0;
      for (int vc = 0; vc < VCS; vc++) outstanding[vc] = 0;
    endfunction

    function void receive(int cycle, int vc);
      outstanding[vc]++;
      due_cycle.push_back(cycle + $urandom_range(delay_min, delay_max));
      due_vc.push_back(vc);
    endfunction

    function void reset();
      for (int vc = 0; vc < VCS; vc++) outstanding[vc] = 0;
      due_cycle.delete();
      due_vc.delete();
    endfunction

    function int total_outstanding();
      int total = 0;
      for (int vc = 0; vc < VCS; vc++) total += outstanding[vc];
      return total;
    endfunction

    function bit step(int cycle, output logic [VC_W-1:0] vc_out);
      if (hold || due_cycle.size() == 0 || due_cycle[0] > cycle) return 0;
      vc_out = VC_W'(due_vc[0]);
      outstanding[due_vc[0]]--;
      void'(due_cycle.pop_front());
      void'(due_vc.pop_front());
      return 1;
    endfunction
  endclass

  // checks every flit leaving the router against the packet it belongs to
  class tb_scoreboard;
    tb_packet packets[int];
    int open_id[PORTS][VCS];
    int open_next[PORTS][VCS];
    int errors;
    int flits_out;
    int packets_done;
    int packets_total;
    bit xy_only;
    bit clamp_on;
    int clamped;
    int port_flits[PORTS];
    int class_flits[PORTS][NUM_CLASSES];
    int last_out_cycle;

    function new();
      errors = 0;
      flits_out = 0;
      packets_done = 0;
      packets_total = 0;
      xy_only = 0;
      clamp_on = 0;
      clamped = 0;
      last_out_cycle = 0;
      for (int p = 0; p < PORTS; p++) begin
        port_flits[p] = 0;
        for (int c = 0; c < NUM_CLASSES; c++) class_flits[p][c] = 0;
        for (int v = 0; v < VCS; v++) open_id[p][v] = -1;
      end
    endfunction

    function void add(tb_packet packet);
      packets[packet.id] = packet;
      packets_total++;
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 20) $display("TB ERROR: %s", message);
    endfunction

    function bit legal(tb_packet packet, int port, int vc);
      int xy;
      xy = xy_port_of(packet.dest);
      if (vc / 2 != int'(packet.cls)) return 0;
      if (vc % 2 == 1) return port == xy;
      if (packet.mode == MODE_ORDERED) return 0;
      if (xy_only) return port == xy;
      return productive(packet.dest, port);
    endfunction

    function void receive(int cycle, logic [TIME_W-1:0] link_now, int port, int vc, flit_t flit,
                          tb_receiver receiver);
      int id;
      int index;
      ctrl_t ctrl;
      tb_packet packet;
      flit_t want;
      payload_t payload;
      bit stand_in;
      payload = payload_t'(flit.payload[PAYLOAD_W-1:0]);
      id = int'(payload.data[31:0]);
      index = int'(payload.data[47:32]);
      ctrl = ctrl_t'(flit.ctrl_a[CTRL_W-1:0]);
      flits_out++;
      last_out_cycle = cycle;
      port_flits[port]++;
      if (vc >= VCS) begin
        fail($sformatf("port %0d flit on vc %0d", port, vc));
        return;
      end
      if (receiver.outstanding[vc] >= DEPTH) begin
        fail($sformatf("port %0d vc %0d flit sent without a credit", port, vc));
      end
      if (!packets.exists(id)) begin
        fail($sformatf("port %0d vc %0d unknown packet %0d", port, vc, id));
        return;
      end
      packet = packets[id];
      class_flits[port][packet.cls]++;
      if (index >= int'(packet.len)) begin
        fail($sformatf("packet %0d flit index %0d beyond length", id, index));
        return;
      end

      // framing per output vc
      if (index == 0) begin
        if (open_id[port][vc] != -1) begin
          fail($sformatf(
               "port %0d vc %0d head of %0d interleaves packet %0d", port, vc, id, open_id[port][vc]
               ));
        end
        if (!legal(packet, port, vc)) begin
          fail($sformatf(
               "packet %0d (dest %0d mode %0d cls %0d) on illegal port %0d vc %0d",
               id,
               packet.dest,
               packet.mode,
               packet.cls,
               port,
               vc
               ));
        end
        if (vc % 2 == 0 && receiver.outstanding[vc] != 0) begin
          fail($sformatf(
               "port %0d adaptive vc %0d reused with %0d credits out",
               port,
               vc,
               receiver.outstanding[vc]
               ));
        end
        if (packet.out_port != -1) begin
          fail($sformatf("packet %0d head duplicated", id));
        end
        packet.out_port = port;
        packet.out_vc = vc;
        packet.head_out_cycle = cycle;
        if (packet.len > 1) begin
          open_id[port][vc]   = id;
          open_next[port][vc] = 1;
        end
      end else begin
        if (open_id[port][vc] != id || open_next[port][vc] != index) begin
          fail($sformatf(
               "port %0d vc %0d flit %0d of packet %0d out of order (open %0d next %0d)",
               port,
               vc,
               index,
               id,
               open_id[port][vc],
               open_next[port][vc]
               ));
        end
        open_next[port][vc] = index + 1;
        if (index == int'(packet.len) - 1) open_id[port][vc] = -1;
      end

      // contents after correction and route rewrite
      want = packet.expected(index, port);
      if (flit.ctrl_a != want.ctrl_a || flit.ctrl_b != want.ctrl_b) begin
        fail($sformatf(
             "packet %0d flit %0d ctrl %h/%h expected %h",
             id,
             index,
             flit.ctrl_a,
             flit.ctrl_b,
             want.ctrl_a
             ));
      end
      if (flit.hdr_a != want.hdr_a || flit.hdr_b != want.hdr_b) begin
        fail($sformatf(
             "packet %0d flit %0d header %h/%h expected %h",
             id,
             index,
             flit.hdr_a,
             flit.hdr_b,
             want.hdr_a
             ));
      end
      // Birth and level, charged or stand-in. Every flit behind one that left with the
      // stand-in must have it too.
      begin
        int top_birth;
        bit top_required;
        bit top_allowed;
        top_birth = ((int'(link_now) / 16 - 2047) % 4096 + 4096) % 4096;
        rule_head_form(int'(link_now), cycle - packet.head_sent_cycle,
                       int'(time_epoch(packet.birth)), top_required, top_allowed);
        if (index != 0 && packet.stand_in_out) begin
          top_required = 1;
          top_allowed = 1;
        end
        stand_in = top_allowed && int'(flit.birth) == top_birth && int'(flit.level) == 2047;
        if (index == 0) packet.head_out = flit;
        if (top_required && !stand_in) begin
          fail($sformatf("packet %0d flit %0d at level 2047 left with birth %0d level %0d", id,
                         index, flit.birth, flit.level));
        end
        packet.stand_in_out = stand_in;
      end
      begin
        int want_birth;
        want_birth = rule_birth(int'(packet.birth), 1);
        if (clamp_on && vc % 2 == 1 && port != PORT_LOCAL) begin
          want_birth = rule_clamp(int'(link_now), int'(time_epoch(packet.birth)),
                                  int'(packet.header().src), port);
          if (want_birth != rule_birth(int'(packet.birth), 1)) clamped++;
        end
        if (!stand_in && int'(flit.birth) != want_birth) begin
          fail($sformatf("packet %0d flit %0d birth %0d, expected %0d", id, index, flit.birth,
                         want_birth));
        end
        if (!stand_in && int'(flit.level) != rule_level(int'(link_now), want_birth)) begin
          fail($sformatf("packet %0d flit %0d level %0d", id, index, flit.level));
        end
      end
      if (!packet.poisoned[index] && flit.payload != want.payload) begin
        fail($sformatf("packet %0d flit %0d payload differs", id, index));
      end
      packet.received++;
      if (packet.received == int'(packet.len)) packets_done++;
    endfunction

    // packets not wholly out of the router at a reset are lost with it
    function void reset();
      int lost[$];
      foreach (packets[id]) if (packets[id].received != int'(packets[id].len)) lost.push_back(id);
      foreach (lost[index]) packets.delete(lost[index]);
      packets_total -= lost.size();
      for (int p = 0; p < PORTS; p++) for (int v = 0; v < VCS; v++) open_id[p][v] = -1;
    endfunction

    function void final_check();
      foreach (packets[id]) begin
        if (packets[id].received != int'(packets[id].len)) begin
          fail($sformatf(
               "packet %0d: %0d of %0d flits delivered", id, packets[id].received, packets[id].len
               ));
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < VCS; v++) begin
          if (open_id[p][v] != -1) fail($sformatf("port %0d vc %0d left open", p, v));
        end
      end
    endfunction
  endclass

endpackage
