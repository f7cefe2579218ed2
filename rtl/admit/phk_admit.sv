module phk_admit
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic            [   NODE_W-1:0] node_id,
    input  logic            [   TIME_W-1:0] now,
    // verilator lint_off UNUSEDSIGNAL
    // admission reads only the flow reset command and the fairness fields
    input  cfg_t                            cfg,
    // verilator lint_on UNUSEDSIGNAL
           phk_inject_if.rx                 inject,
           phk_link_if.tx                   to_router,
           phk_space_if.rx                  space_in,
           phk_space_if.tx                  space_out,
           phk_stat_if.unit                 stat,
    output logic            [MAX_NODES-1:0] drained
);

  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned X_W = $clog2(MESH_X);
  localparam int unsigned DEST_W = $clog2(NODES);
  localparam int unsigned FLOWS = NODES * NUM_CLASSES;
  localparam int unsigned FLOW_W = DEST_W + CLASS_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned CREDIT_W = $clog2(VC_DEPTH + 1);
  localparam logic [2:0] ECC_PLACE_TABLE = 3'd7;
  localparam logic [2:0] TABLE_SENT = 3'd0;
  localparam logic [2:0] TABLE_ACKED = 3'd1;
  localparam int unsigned NODE_LIMIT = NODES;

  // space in pages: used takes 9 bits, every other figure 8
  localparam int unsigned USED_W = PAGE_W + 1;
  localparam logic [PAGE_W-1:0] SHARE = PAGE_W'(share_pages(NODES));
  localparam logic [PAGE_W-1:0] OWN_SHARE = PAGE_W'(OWN_SHARE_PAGES);
  localparam logic [USED_W-1:0] POOL = USED_W'(pool_pages(NODES));

  // lead in 1/16 cycle, up to 64 epochs of 256
  localparam int unsigned LEAD_W = 15;
  localparam int unsigned CHARGE_W = LEN_W + FAIR_PERIOD_W;
  localparam logic [LEAD_W-1:0] LEAD_CYCLE = LEAD_W'(16);
  localparam logic [LEAD_W-1:0] LEAD_MAX = LEAD_W'(FAIR_WINDOW_MAX * 256);

  typedef struct packed {
    logic [SEQ_W-1:0]   seq;
    logic [COUNT_W-1:0] count;
  } sent_t;

  // staged flit, decided a cycle after the ingress hands it over
  inject_flit_t              in_flit;
  logic                      stage_valid;
  logic                      stage_fresh;
  logic                      load;
  logic                      load_head;
  logic                      next_head;
  logic         [FLOW_W-1:0] next_flow;
  logic         [DEST_W-1:0] next_dest;
  logic                      in_head;
  logic                      in_tail;
  logic         [DEST_W-1:0] head_dest;
  logic         [FLOW_W-1:0] head_flow;

  assign next_head = inject.flit.ctrl.ftype[0];
  assign next_dest = inject.flit.hdr.dest[DEST_W-1:0];
  assign next_flow = {next_dest, inject.flit.hdr.cls};
  assign in_head   = in_flit.ctrl.ftype[0];
  assign in_tail   = in_flit.ctrl.ftype[1];
  assign head_dest = in_flit.hdr.dest[DEST_W-1:0];
  assign head_flow = {head_dest, in_flit.hdr.cls};
  assign load_head = load && next_head;

  // Sends and acknowledgements count in separate tables, so both can be written in one
  // cycle. A flow's outstanding packets are its sent count less its acknowledged count,
  // modulo the field width.
  logic    [   FLOWS-1:0] sent_known;
  logic    [   FLOWS-1:0] acked_known;

  // flows whose table word was lost in both copies, and the software reset that clears them
  logic    [   FLOWS-1:0] fenced_q;
  logic                   dropping;
  logic                   reset_hit;
  logic                   fence_hit;
  logic    [  FLOW_W-1:0] reset_flow;

  // table writes, each applied a cycle after it is decided
  logic                   send_write;
  logic    [  FLOW_W-1:0] send_flow;
  sent_t                  send_entry;
  logic                   send_last_write;
  logic    [  FLOW_W-1:0] send_last_flow;
  sent_t                  send_last_entry;
  logic                   acked_write;
  logic    [  FLOW_W-1:0] acked_write_flow;
  logic    [ COUNT_W-1:0] acked_write_entry;
  logic                   acked_last;
  logic    [  FLOW_W-1:0] acked_last_flow;
  logic    [ COUNT_W-1:0] acked_last_entry;

  // message of the previous cycle
  logic                   msg_valid;
  space_kind_e            msg_kind;
  logic    [  NODE_W-1:0] msg_origin;
  logic    [ CLASS_W-1:0] msg_cls;
  logic    [  PAGE_W-1:0] msg_pages;
  logic                   msg_wanted;
  logic                   msg_known;
  logic                   ack_valid;
  logic    [  FLOW_W-1:0] ack_flow;
  logic                   ack_read;
  logic    [  FLOW_W-1:0] ack_in_flow;

  // link state
  logic    [CREDIT_W-1:0] credits            [NUM_VCS];
  logic                   in_packet;
  logic    [    VC_W-1:0] packet_vc;
  logic                   waited;

  // table reads
  sent_t                  sent_head_read;
  logic    [ COUNT_W-1:0] sent_ack_read;
  logic    [ COUNT_W-1:0] acked_head_read;
  logic    [ COUNT_W-1:0] acked_ack_read;
  logic    [         3:0] read_checked;
  logic    [         3:0] read_corrected;
  logic    [         3:0] read_double;
  logic    [         3:0] read_lost;
  logic                   head_sent_known_q;
  logic                   head_acked_known_q;
  logic                   ack_sent_known_q;
  logic                   ack_acked_known_q;

  assign ack_read = rst_n && space_in.valid && (space_in.msg.kind == SPACE_ACK);
  assign ack_in_flow = {space_in.msg.origin[DEST_W-1:0], space_in.msg.cls};

  assign reset_hit = cfg.flow_reset.valid && (cfg.flow_reset.src == node_id) &&
      (32'(cfg.flow_reset.dest) < NODE_LIMIT);
  assign fence_hit = cfg.flow_reset.fence && (cfg.flow_reset.src == node_id) &&
      (32'(cfg.flow_reset.dest) < NODE_LIMIT);
  assign reset_flow = {cfg.flow_reset.dest[DEST_W-1:0], cfg.flow_reset.cls};

  // words of a reset flow still held in registers
  logic staged_reset;
  logic send_reset;
  logic ack_stage_reset;
  logic acked_reset;

  assign staged_reset = reset_hit && (reset_flow == head_flow);
  assign send_reset = reset_hit && (reset_flow == send_flow);
  assign ack_stage_reset = reset_hit && (reset_flow == ack_flow);
  assign acked_reset = reset_hit && (reset_flow == acked_write_flow);

  phk_ram_ecc #(
      .WIDTH        ($bits(sent_t)),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_sent_head (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && send_write),
      .wr_addr     (send_flow),
      .wr_data     (send_entry),
      .rd_en       (load_head),
      .rd_addr     (next_flow),
      .rd_data     (sent_head_read),
      .rd_check    (read_checked[0]),
      .rd_corrected(read_corrected[0]),
      .rd_double   (read_double[0]),
      .rd_lost     (read_lost[0])
  );

  phk_ram_ecc #(
      .WIDTH        (COUNT_W),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_acked_head (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && acked_write),
      .wr_addr     (acked_write_flow),
      .wr_data     (acked_write_entry),
      .rd_en       (load_head),
      .rd_addr     (next_flow),
      .rd_data     (acked_head_read),
      .rd_check    (read_checked[1]),
      .rd_corrected(read_corrected[1]),
      .rd_double   (read_double[1]),
      .rd_lost     (read_lost[1])
  );

  // the acknowledgement side needs no sequence number
  phk_ram_ecc #(
      .WIDTH        (COUNT_W),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_sent_ack (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && send_write),
      .wr_addr     (send_flow),
      .wr_data     (send_entry.count),
      .rd_en       (ack_read),
      .rd_addr     (ack_in_flow),
      .rd_data     (sent_ack_read),
      .rd_check    (read_checked[2]),
      .rd_corrected(read_corrected[2]),
      .rd_double   (read_double[2]),
      .rd_lost     (read_lost[2])
  );

  phk_ram_ecc #(
      .WIDTH        (COUNT_W),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_acked_ack (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && acked_write),
      .wr_addr     (acked_write_flow),
      .wr_data     (acked_write_entry),
      .rd_en       (ack_read),
      .rd_addr     (ack_in_flow),
      .rd_data     (acked_ack_read),
      .rd_check    (read_checked[3]),
      .rd_corrected(read_corrected[3]),
      .rd_double   (read_double[3]),
      .rd_lost     (read_lost[3])
  );

  // A flow has no entry until its first write, so the RAM words are ignored until then. A
  // flow reset clears the flags, which also hides a damaged word until the next write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_known  <= '0;
      acked_known <= '0;
    end else begin
      if (send_write) sent_known[send_flow] <= 1'b1;
      if (acked_write) acked_known[acked_write_flow] <= 1'b1;
      if (reset_hit) begin
        sent_known[reset_flow]  <= 1'b0;
        acked_known[reset_flow] <= 1'b0;
      end
    end
  end

  // a read in the cycle of a flow reset already sees the flow as reset
  logic head_reset;
  logic ack_reset;

  assign head_reset = reset_hit && (reset_flow == next_flow);
  assign ack_reset  = reset_hit && (reset_flow == ack_in_flow);

  always_ff @(posedge clk) begin
    head_sent_known_q  <= sent_known[next_flow] && !head_reset;
    head_acked_known_q <= acked_known[next_flow] && !head_reset;
    ack_sent_known_q   <= sent_known[ack_in_flow] && !ack_reset;
    ack_acked_known_q  <= acked_known[ack_in_flow] && !ack_reset;
  end

  // staged head entry
  sent_t              sent_base;
  sent_t              sent_now;
  sent_t              sent_q;
  logic [COUNT_W-1:0] acked_base;
  logic [COUNT_W-1:0] acked_now;
  logic [COUNT_W-1:0] acked_q;

  // The read of a fresh head misses the writes of its load cycle and of this cycle, and a
  // waiting head keeps its entry in a register that follows the writes to its flow.
  always_comb begin
    if (stage_fresh) begin
      if (send_last_write && (send_last_flow == head_flow)) begin
        sent_base = send_last_entry;
      end else begin
        sent_base = head_sent_known_q ? sent_head_read : '0;
      end
      if (acked_last && (acked_last_flow == head_flow)) begin
        acked_base = acked_last_entry;
      end else begin
        acked_base = head_acked_known_q ? acked_head_read : '0;
      end
    end else begin
      sent_base  = sent_q;
      acked_base = acked_q;
    end
    sent_now  = (send_write && (send_flow == head_flow)) ? send_entry : sent_base;
    acked_now = (acked_write && (acked_write_flow == head_flow)) ? acked_write_entry : acked_base;
  end

  // A waiting head of a reset flow is decided from then on as a fresh head after the reset
  // would be, because the acknowledgements it waits for no longer reach its flow's counts.
  always_ff @(posedge clk) begin
    sent_q  <= staged_reset ? '0 : sent_now;
    acked_q <= staged_reset ? '0 : acked_now;
  end

  // Flow epochs. The staged head keeps the epoch of its flow from its load on, and a reset of
  // its flow toggles the copy from the next cycle. A head sent in the reset cycle still carries
  // the number and epoch from before the reset.
  logic [FLOWS-1:0] epoch_q;
  logic             stage_epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (reset_hit) begin
      epoch_q[reset_flow] <= !epoch_q[reset_flow];
    end
  end

  always_ff @(posedge clk) begin
    if (load_head) begin
      stage_epoch <= epoch_q[next_flow] ^ head_reset;
    end else if (staged_reset) begin
      stage_epoch <= !stage_epoch;
    end
  end

  logic [SEQ_W-1:0] seq_now;
  logic             flow_busy;
  mode_e            head_mode;

  assign seq_now   = sent_now.seq;
  assign flow_busy = (sent_now.count != acked_now);
  assign head_mode = flow_busy ? MODE_ORDERED : MODE_OPEN;

  logic head_go;
  logic head_lost;
  logic head_fenced;

  // message register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msg_valid <= 1'b0;
    end else begin
      msg_valid <= space_in.valid;
    end
    msg_kind   <= space_in.msg.kind;
    msg_origin <= space_in.msg.origin;
    msg_cls    <= space_in.msg.cls;
    msg_pages  <= space_in.msg.pages;
    msg_wanted <= space_in.msg.wanted;
  end

  assign msg_known = (32'(msg_origin) < NODE_LIMIT);
  assign ack_valid = msg_valid && msg_known && (msg_kind == SPACE_ACK);
  assign ack_flow  = {msg_origin[DEST_W-1:0], msg_cls};

  // messages are always accepted
  assign space_in.ready = 1'b1;

  // space per destination
  logic [ PAGE_W-1:0] lease_q  [NODES];
  logic [ USED_W-1:0] used_q   [NODES];
  logic [  NODES-1:0] asked_q;

  // Outgoing messages wait per destination: the pages of every return made since the last
  // RETURN was sent, merged into one count, and at most one request. Nothing else is queued,
  // so the receive side never waits for the send side.
  logic [ PAGE_W-1:0] give_q   [NODES];
  logic [  NODES-1:0] ask_q;
  logic [ PAGE_W-1:0] need_q   [NODES];
  logic [CLASS_W-1:0] ask_cls_q[NODES];

  typedef struct packed {
    logic [PAGE_W-1:0] lease;
    logic [USED_W-1:0] used;
    logic [USED_W-1:0] free;
    logic              asked;
  } space_t;

  typedef struct packed {
    space_t            space;
    logic [PAGE_W-1:0] give;
    logic              bad;
  } space_step_t;

  typedef struct packed {
    space_step_t       step;
    logic [PAGE_W-1:0] need;
  } ask_t;

  logic msg_ack;
  logic msg_grant;
  logic msg_recall;
  logic msg_takes_back;

  assign msg_ack = msg_valid && msg_known && (msg_kind == SPACE_ACK);
  assign msg_grant = msg_valid && msg_known && (msg_kind == SPACE_GRANT);
  assign msg_recall = msg_valid && msg_known && (msg_kind == SPACE_RECALL);
  assign msg_takes_back = (msg_ack && msg_wanted) || msg_recall;

  function automatic logic [PAGE_W-1:0] share_at(logic [DEST_W-1:0] dest);
    return (NODE_W'(dest) == node_id) ? OWN_SHARE : SHARE;
  endfunction

  function automatic logic [PAGE_W-1:0] lesser(logic [PAGE_W-1:0] lease, logic [USED_W-1:0] room);
    return (USED_W'(lease) <= room) ? lease : PAGE_W'(room);
  endfunction

  // A request first returns the free lease and then asks for the shortfall or for the space
  // held, whichever is more, within the pool and the largest cost.
  function automatic ask_t ask_for(space_t state, logic [PAGE_W-1:0] share,
                                   logic [PAGE_W-1:0] cost);
    ask_t              ask;
    logic [USED_W-1:0] short_by;
    logic [USED_W-1:0] held;
    logic [USED_W-1:0] want;
    logic [USED_W-1:0] room;

    ask.step.space = state;
    ask.step.give = lesser(state.lease, state.free);
    ask.step.space.lease = state.lease - ask.step.give;
    ask.step.space.free = state.free - USED_W'(ask.step.give);
    ask.step.space.asked = 1'b1;
    ask.step.bad = 1'b0;

    short_by = USED_W'(cost) - ask.step.space.free;
    held = USED_W'(share) + USED_W'(ask.step.space.lease);
    room = POOL - USED_W'(ask.step.space.lease);
    want = (short_by > held) ? short_by : held;
    if (want > room) want = room;
    ask.need = (want > USED_W'(MAX_COST_PAGES)) ? PAGE_W'(MAX_COST_PAGES) : PAGE_W'(want);
    return ask;
  endfunction

  // The message of the cycle acts after the decision. A wanted acknowledgement or a recall
  // returns the free lease beyond keep, the cost of a head that fits but waits for a credit, so
  // that the grant of a waiting head is never returned before the head is sent.
  function automatic space_step_t take_msg(space_step_t step_in, logic ack, logic grant,
                                           logic takes_back, logic [PAGE_W-1:0] pages,
                                           logic [USED_W-1:0] keep);
    space_step_t       step;
    logic [PAGE_W-1:0] give;

    step = step_in;
    step.bad = 1'b0;
    if (ack) begin
      if (step.space.used >= USED_W'(pages)) begin
        step.space.used = step.space.used - USED_W'(pages);
        step.space.free = step.space.free + USED_W'(pages);
      end else begin
        step.bad = 1'b1;
      end
    end
    if (grant) begin
      if (step.space.asked && (USED_W'(step.space.lease) + USED_W'(pages) <= POOL)) begin
        step.space.lease = step.space.lease + pages;
        step.space.free = step.space.free + USED_W'(pages);
        step.space.asked = 1'b0;
      end else begin
        step.bad = 1'b1;
      end
    end
    give = takes_back ? lesser(step.space.lease, step.space.free - keep) : '0;
    step.space.lease = step.space.lease - give;
    step.space.free = step.space.free - USED_W'(give);
    step.give = step.give + give;
    return step;
  endfunction

  // One message a cycle, so destinations other than the staged head's share one update,
  // read and written through the origin of the message.
  logic [DEST_W-1:0] msg_dest;
  logic [ NODES-1:0] msg_here;
  space_t            origin_space;
  space_step_t       origin_step;

  assign msg_dest = msg_origin[DEST_W-1:0];

  always_comb begin
    space_step_t origin_in;
    origin_space.lease = lease_q[msg_dest];
    origin_space.used = used_q[msg_dest];
    origin_space.asked = asked_q[msg_dest];
    origin_space.free = USED_W'(share_at(msg_dest)) + USED_W'(origin_space.lease)
        - origin_space.used;
    origin_in = '{space: origin_space, give: '0, bad: 1'b0};
    origin_step = take_msg(origin_in, msg_ack, msg_grant, msg_takes_back, msg_pages, '0);
    for (int node = 0; node < NODES; node++) begin
      msg_here[node] = msg_valid && msg_known && (msg_dest == DEST_W'(node));
    end
  end

  // The staged head keeps a copy of the space at its destination in registers, taken a cycle
  // ahead, so that the decision reads no table of destinations.
  logic [DEST_W-1:0] space_dest_q;
  logic [PAGE_W-1:0] head_cost;
  logic [PAGE_W-1:0] head_share;
  logic [PAGE_W-1:0] head_lease_q;
  logic [USED_W-1:0] head_used_q;
  logic [USED_W-1:0] head_free_q;
  logic              head_asked_q;
  logic              head_staged;
  logic              head_fits;
  logic              head_decide;
  logic              ask_go;
  logic              msg_at_head;

  assign head_staged = stage_valid && !in_packet && in_head;
  assign head_fits = (head_free_q >= USED_W'(head_cost));
  assign head_decide = rst_n && head_staged && !head_fenced;
  assign head_share = share_at(space_dest_q);
  assign msg_at_head = msg_valid && msg_known && (msg_dest == space_dest_q);

  // Every outcome of the decision is worked out with the message after it, and the late
  // decision only selects one.
  space_t            copy;
  space_t            copy_sent;
  space_step_t       kept;
  space_step_t       sent;
  ask_t              ask_sent;
  ask_t              ask_waiting;
  space_step_t       after_idle;
  space_step_t       after_held;
  space_step_t       after_sent;
  space_step_t       after_ask_sent;
  space_step_t       after_ask_waiting;
  space_step_t       after;
  logic [USED_W-1:0] cost;
  logic              ask_ahead;
  logic              ask_waiting_ok;
  logic              hold_fit;
  logic              copy_ack;
  logic              copy_grant;
  logic              copy_takes_back;

  assign cost = USED_W'(head_cost);
  assign copy = '{lease: head_lease_q, used: head_used_q, free: head_free_q, asked: head_asked_q};
  assign copy_sent = '{lease: head_lease_q, used: head_used_q + cost, free: head_free_q - cost,
                       asked: head_asked_q};

  // A request is made only when a grant could cover the head, counted after the send for a
  // request made ahead of the next packet.
  assign ask_ahead = !head_asked_q && (copy_sent.free < cost)
      && ((USED_W + 1)'(copy_sent.free) + (USED_W + 1)'(POOL - USED_W'(head_lease_q))
          >= (USED_W + 1)'(cost));
  assign ask_waiting_ok = !head_asked_q && !head_fits
      && ((USED_W + 1)'(head_free_q) + (USED_W + 1)'(POOL - USED_W'(head_lease_q))
          >= (USED_W + 1)'(cost));
  assign ask_go = (head_go && ask_ahead) || (head_decide && ask_waiting_ok);
  assign hold_fit = head_decide && head_fits && !head_go;

  assign copy_ack = msg_ack && msg_at_head;
  assign copy_grant = msg_grant && msg_at_head;
  assign copy_takes_back = msg_takes_back && msg_at_head;

  always_comb begin
    kept = '{space: copy, give: '0, bad: 1'b0};
    sent = '{space: copy_sent, give: '0, bad: 1'b0};
    ask_sent = ask_for(copy_sent, head_share, head_cost);
    ask_waiting = ask_for(copy, head_share, head_cost);

    after_idle = take_msg(kept, copy_ack, copy_grant, copy_takes_back, msg_pages, '0);
    after_held = take_msg(kept, copy_ack, copy_grant, copy_takes_back, msg_pages, cost);
    after_sent = take_msg(sent, copy_ack, copy_grant, copy_takes_back, msg_pages, '0);
    after_ask_sent = take_msg(ask_sent.step, copy_ack, copy_grant, copy_takes_back, msg_pages, '0);
    after_ask_waiting = take_msg(ask_waiting.step, copy_ack, copy_grant, copy_takes_back,
                                 msg_pages, '0);

    if (head_go) begin
      after = ask_go ? after_ask_sent : after_sent;
    end else if (ask_go) begin
      after = after_ask_waiting;
    end else if (hold_fit) begin
      after = after_held;
    end else begin
      after = after_idle;
    end
  end

  always_ff @(posedge clk) begin
    if (load_head) head_cost <= cost_pages(inject.flit.hdr.len);
  end

  // The copy follows its destination until a head to another destination is loaded, which
  // takes the state of that destination after the message of this cycle. The decision of this
  // cycle is at the old destination, so it does not reach the load.
  logic              pick_other;
  space_t            loaded;
  logic [USED_W-1:0] held_free;

  assign pick_other = load_head && (next_dest != space_dest_q);
  assign held_free = USED_W'(share_at(next_dest)) + USED_W'(lease_q[next_dest]) - used_q[next_dest];
  assign loaded = msg_here[next_dest] ? origin_step.space : '{
      lease: lease_q[next_dest], used: used_q[next_dest], free: held_free,
      asked: asked_q[next_dest]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      space_dest_q <= '0;
      head_lease_q <= '0;
      head_used_q  <= '0;
      head_free_q  <= USED_W'((node_id == '0) ? OWN_SHARE : SHARE);
      head_asked_q <= 1'b0;
    end else if (pick_other) begin
      space_dest_q <= next_dest;
      head_lease_q <= loaded.lease;
      head_used_q  <= loaded.used;
      head_free_q  <= loaded.free;
      head_asked_q <= loaded.asked;
    end else begin
      head_lease_q <= after.space.lease;
      head_used_q  <= after.space.used;
      head_free_q  <= after.space.free;
      head_asked_q <= after.space.asked;
    end
  end

  // outgoing messages
  logic [ NODES-1:0] out_pending;
  logic [ NODES-1:0] out_choice;
  logic [ NODES-1:0] pick_q;
  logic              pick_valid_q;
  logic              pick_load;
  logic              out_load;
  logic [ NODES-1:0] send_give;
  logic [ NODES-1:0] send_ask;
  space_msg_t        out_msg;

  // The arbiter picks a destination a cycle ahead of its message, so the 64-way choice and
  // the update of the counts it clears sit in different cycles. The picked destination stays
  // pending until its message is loaded, because only a send clears the counts, so it is
  // left out of the next choice unless a REQUEST remains behind the RETURN being sent.
  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      logic give_any;
      give_any = (give_q[node] != '0);
      out_pending[node] = pick_q[node] ? (give_any && ask_q[node]) : (give_any || ask_q[node]);
    end
  end

  assign out_load  = rst_n && pick_valid_q && (!space_out.valid || space_out.ready);
  assign pick_load = rst_n && (!pick_valid_q || out_load) && (out_pending != '0);

  phk_rr_arb #(
      .N(NODES)
  ) u_out_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (out_pending),
      .update(pick_load),
      .grant (out_choice)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else if (!pick_valid_q || out_load) begin
      pick_valid_q <= (out_pending != '0);
      pick_q <= out_choice;
    end
  end

  // The counts of the picked destination are read in the send cycle, so a return merged
  // after the pick goes out with it. A return goes ahead of the request of its destination.
  always_comb begin
    logic [PAGE_W-1:0] pages_give;
    logic [PAGE_W-1:0] pages_need;
    logic [CLASS_W-1:0] cls;
    logic [NODE_W-1:0] dest;
    pages_give = '0;
    pages_need = '0;
    cls = '0;
    dest = '0;
    for (int node = 0; node < NODES; node++) begin
      if (pick_q[node]) begin
        pages_give = pages_give | give_q[node];
        pages_need = pages_need | need_q[node];
        cls = cls | ask_cls_q[node];
        dest = dest | NODE_W'(node);
      end
      send_give[node] = out_load && pick_q[node] && (give_q[node] != '0);
      send_ask[node] = out_load && pick_q[node] && (give_q[node] == '0);
    end
    out_msg = '0;
    out_msg.dest = dest;
    out_msg.origin = node_id;
    if (pages_give != '0) begin
      out_msg.kind  = SPACE_RETURN;
      out_msg.pages = pages_give;
    end else begin
      out_msg.kind  = SPACE_REQUEST;
      out_msg.cls   = cls;
      out_msg.pages = pages_need;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      space_out.valid <= 1'b0;
    end else if (!space_out.valid || space_out.ready) begin
      space_out.valid <= pick_valid_q;
    end
    if (out_load) space_out.msg <= out_msg;
  end

  // Space state update: the head's destination from the copy, the origin of the message from
  // the shared update, every other destination held.
  always_ff @(posedge clk) begin
    for (int node = 0; node < NODES; node++) begin
      logic here;
      logic [PAGE_W-1:0] give;
      here = (space_dest_q == DEST_W'(node));
      give = here ? after.give : (msg_here[node] ? origin_step.give : '0);
      if (!rst_n) begin
        lease_q[node] <= '0;
        used_q[node] <= '0;
        asked_q[node] <= 1'b0;
        give_q[node] <= '0;
        ask_q[node] <= 1'b0;
      end else begin
        if (here) begin
          lease_q[node] <= after.space.lease;
          used_q[node] <= after.space.used;
          asked_q[node] <= after.space.asked;
        end else if (msg_here[node]) begin
          lease_q[node] <= origin_step.space.lease;
          used_q[node] <= origin_step.space.used;
          asked_q[node] <= origin_step.space.asked;
        end
        give_q[node] <= send_give[node] ? give : give_q[node] + give;
        ask_q[node] <= (ask_q[node] && !send_ask[node]) || (here && ask_go);
      end
      if (here && ask_go) begin
        need_q[node] <= head_go ? ask_sent.need : ask_waiting.need;
        ask_cls_q[node] <= in_flit.hdr.cls;
      end
    end
  end

  // destinations beyond the mesh read 0
  always_comb begin
    drained = '0;
    for (int node = 0; node < NODES; node++) begin
      drained[node] = (used_q[node] == '0);
    end
  end

  // virtual channel and credits
  logic [VC_W-1:0] head_vc;
  logic            head_vc_free;
  logic [VC_W-1:0] flit_vc;
  logic            body_go;
  logic            drop_go;
  logic            body_drop;
  logic            send;
  logic            accept;

  assign head_vc = (head_mode == MODE_ORDERED) ? escape_vc(
      in_flit.hdr.cls
  ) : adaptive_vc(
      in_flit.hdr.cls
  );

  // A head may follow a tail into either vc of the local link with one credit. A packet
  // waiting in the local input holds no other vc, so the adaptive vcs need not be atomic here.
  assign head_vc_free = (credits[head_vc] != '0);

  // a fenced head and the rest of its frame leave the stage without a credit
  assign head_fenced = fenced_q[head_flow] || head_lost;
  assign head_go = head_decide && head_fits && head_vc_free;
  assign body_go = rst_n && stage_valid && in_packet && (credits[packet_vc] != '0);
  assign drop_go = rst_n && stage_valid && !in_packet && !dropping && in_head && head_fenced;
  assign body_drop = rst_n && stage_valid && dropping;
  assign send = head_go || body_go;
  assign accept = send || drop_go || body_drop;
  assign flit_vc = in_packet ? packet_vc : head_vc;

  // stage register
  assign inject.ready = rst_n && (!stage_valid || accept);
  assign load = inject.valid && inject.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_fresh <= 1'b0;
    end else begin
      stage_valid <= load || (stage_valid && !accept);
      stage_fresh <= load && next_head;
    end
  end

  always_ff @(posedge clk) begin
    if (load) in_flit <= inject.flit;
  end

  // fair share lead
  logic                     fair_on;
  logic [FAIR_WINDOW_W-1:0] window_epochs;
  logic [       LEAD_W-1:0] lead_cap;
  logic [     CHARGE_W-1:0] charge_product;
  logic [       LEAD_W-1:0] charge;
  logic [       LEAD_W-1:0] lead;
  logic [         LEAD_W:0] lead_sum;
  logic [       LEAD_W-1:0] lead_decayed;
  logic [       LEAD_W-1:0] lead_next;

  assign fair_on = (cfg.fair_period != '0) && (cfg.fair_window != '0);
  assign window_epochs = (32'(cfg.fair_window) > FAIR_WINDOW_MAX) ? FAIR_WINDOW_W'(FAIR_WINDOW_MAX) :
      cfg.fair_window;
  assign lead_cap = LEAD_W'({window_epochs, 8'd0});

  // The charge of a head is multiplied out as it loads, so the send cycle only adds. It
  // saturates at the largest lead and not at the window of the load cycle, because the window
  // of the send cycle caps the sum.
  assign charge_product = CHARGE_W'(inject.flit.hdr.len) * CHARGE_W'(cfg.fair_period);

  always_ff @(posedge clk) begin
    if (load && next_head) begin
      charge <= (charge_product >= CHARGE_W'(LEAD_MAX)) ? LEAD_MAX : LEAD_W'(charge_product);
    end
  end

  assign lead_sum = (LEAD_W + 1)'(lead) + (LEAD_W + 1)'(charge);
  assign lead_decayed = (lead > LEAD_CYCLE) ? lead - LEAD_CYCLE : '0;

  always_comb begin
    if (head_go) begin
      lead_next = (lead_sum >= (LEAD_W + 1)'(lead_cap)) ? lead_cap : LEAD_W'(lead_sum);
    end else begin
      lead_next = (lead_decayed > lead_cap) ? lead_cap : lead_decayed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !fair_on) begin
      lead <= '0;
    end else begin
      lead <= lead_next;
    end
  end

  // A head sent with a lead is stamped that far past its presentation time, so a wait at
  // admission still counts. Ordered packets keep their presentation time, because they cannot
  // leave the escape vc.
  // The rest of a stamped packet carries the stamp of its head. Flits of any other packet carry
  // their own birth, which the ingress gives every beat of a frame.
  logic [ TIME_W-1:0] lead_birth;
  logic               head_stamped;
  logic               packet_stamped;
  logic [EPOCH_W-1:0] packet_birth;
  logic               flit_stamped;
  logic [EPOCH_W-1:0] stamp_epoch;
  logic [EPOCH_W-1:0] own_epoch;
  logic [EPOCH_W-1:0] link_epoch;
  logic [EPOCH_W-1:0] flit_birth;
  logic [  AGE_W-1:0] stamp_level;
  logic [  AGE_W-1:0] own_level;
  logic [  AGE_W-1:0] flit_level;

  assign lead_birth   = in_flit.birth + TIME_W'(lead[LEAD_W-1:4]);
  assign head_stamped = fair_on && (lead != '0) && (head_mode != MODE_ORDERED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_stamped <= 1'b0;
    end else if (head_go) begin
      packet_stamped <= head_stamped;
    end
  end

  always_ff @(posedge clk) begin
    if (head_go) packet_birth <= time_epoch(lead_birth);
  end

  // both levels are worked out ahead of the admission mode, which only selects
  assign flit_stamped = in_packet ? packet_stamped : head_stamped;
  assign stamp_epoch = in_packet ? packet_birth : time_epoch(lead_birth);
  assign own_epoch = time_epoch(in_flit.birth);
  assign link_epoch = time_epoch(now + 1'b1);
  assign flit_birth = flit_stamped ? stamp_epoch : own_epoch;
  assign stamp_level = age_level(link_epoch, stamp_epoch);
  assign own_level = age_level(link_epoch, own_epoch);
  assign flit_level = flit_stamped ? stamp_level : own_level;

  // packet and wait state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      packet_vc <= '0;
      waited    <= 1'b0;
      dropping  <= 1'b0;
    end else begin
      if (head_go) begin
        in_packet <= !in_tail;
        packet_vc <= head_vc;
      end else if (body_go && in_tail) begin
        in_packet <= 1'b0;
      end

      if (drop_go) begin
        dropping <= !in_tail;
      end else if (body_drop && in_tail) begin
        dropping <= 1'b0;
      end

      if (head_go || drop_go) begin
        waited <= 1'b0;
      end else if (head_staged && !head_fits) begin
        waited <= 1'b1;
      end
    end
  end

  // credit counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credits[vc] <= CREDIT_W'(VC_DEPTH);
      end
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (send && (flit_vc == VC_W'(vc))
            && !(to_router.credit_valid && (to_router.credit_vc == VC_W'(vc)))) begin
          credits[vc] <= credits[vc] - 1'b1;
        end else if (!(send && (flit_vc == VC_W'(vc)))
                     && to_router.credit_valid && (to_router.credit_vc == VC_W'(vc))) begin
          credits[vc] <= credits[vc] + 1'b1;
        end
      end
    end
  end

  // outgoing header and control
  header_t      out_hdr;
  ctrl_code_t   ctrl_code;
  header_code_t hdr_code;
  route_t       first_route;

  assign first_route = route_between(NODE_W'(head_dest), node_id, X_W);

  always_comb begin
    out_hdr = '0;
    if (!in_packet) begin
      out_hdr.dest  = in_flit.hdr.dest;
      out_hdr.src   = node_id;
      out_hdr.cls   = in_flit.hdr.cls;
      out_hdr.seq   = seq_now;
      out_hdr.len   = in_flit.hdr.len;
      out_hdr.epoch = stage_epoch;
      out_hdr.mode  = head_mode;
      out_hdr.route = first_route;
    end
  end

  phk_secded_enc #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_enc (
      .data(in_flit.ctrl),
      .code(ctrl_code)
  );

  phk_secded_enc #(
      .DATA_BITS(HEADER_W)
  ) u_hdr_enc (
      .data(out_hdr),
      .code(hdr_code)
  );

  // local link register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      to_router.valid <= 1'b0;
    end else begin
      to_router.valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      to_router.vc           <= flit_vc;
      to_router.flit.ctrl_a  <= ctrl_code;
      to_router.flit.ctrl_b  <= ctrl_code;
      to_router.flit.hdr_a   <= hdr_code;
      to_router.flit.hdr_b   <= hdr_code;
      to_router.flit.birth   <= flit_birth;
      to_router.flit.level   <= flit_level;
      to_router.flit.payload <= in_flit.payload;
    end
  end

  // send table update
  sent_t send_next;

  always_comb begin
    send_next.seq   = sent_now.seq + 1'b1;
    send_next.count = sent_now.count + 1'b1;
  end

  // acknowledged table update, with the two writes before it forwarded
  logic               ack_lost;
  logic               ack_fenced;
  logic [COUNT_W-1:0] ack_sent;
  logic [COUNT_W-1:0] ack_acked;
  logic               flow_unexpected;

  always_comb begin
    if (send_write && (send_flow == ack_flow)) begin
      ack_sent = send_entry.count;
    end else if (send_last_write && (send_last_flow == ack_flow)) begin
      ack_sent = send_last_entry.count;
    end else begin
      ack_sent = ack_sent_known_q ? sent_ack_read : '0;
    end
    if (acked_write && (acked_write_flow == ack_flow)) begin
      ack_acked = acked_write_entry;
    end else if (acked_last && (acked_last_flow == ack_flow)) begin
      ack_acked = acked_last_entry;
    end else begin
      ack_acked = ack_acked_known_q ? acked_ack_read : '0;
    end
  end

  assign flow_unexpected = ack_valid && !ack_fenced && (ack_sent == ack_acked);

  // space part of the message, and messages the unit never takes
  logic pages_unexpected;

  always_comb begin
    pages_unexpected = 1'b0;
    if (msg_valid) begin
      if (!msg_known) begin
        pages_unexpected = 1'b1;
      end else if (msg_kind == SPACE_ACK || msg_kind == SPACE_GRANT) begin
        pages_unexpected = msg_at_head ? after.bad : origin_step.bad;
      end else begin
        pages_unexpected = (msg_kind != SPACE_RECALL);
      end
    end
  end

  // A write decided before a flow reset is dropped at the reset, together with its
  // forwarding, so the flow reads as reset from the next cycle on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_write <= 1'b0;
      send_last_write <= 1'b0;
      acked_write <= 1'b0;
      acked_last <= 1'b0;
    end else begin
      send_write <= head_go && !staged_reset;
      send_last_write <= send_write && !send_reset;
      acked_write <= ack_valid && !flow_unexpected && !ack_fenced && !ack_stage_reset;
      acked_last <= acked_write && !acked_reset;
    end
  end

  always_ff @(posedge clk) begin
    send_flow         <= head_flow;
    send_entry        <= send_next;
    send_last_flow    <= send_flow;
    send_last_entry   <= send_entry;
    acked_write_flow  <= ack_flow;
    acked_write_entry <= ack_acked + 1'b1;
    acked_last_flow   <= acked_write_flow;
    acked_last_entry  <= acked_write_entry;
  end

  // ecc reports of the words read last cycle that were used from RAM
  logic [3:0] found_corrected;
  logic [3:0] found_double;
  logic [3:0] found_lost;
  logic       head_sent_forwarded;
  logic       head_acked_forwarded;
  logic       ack_sent_forwarded;
  logic       ack_acked_forwarded;

  assign head_sent_forwarded = (send_write && (send_flow == head_flow))
      || (send_last_write && (send_last_flow == head_flow));
  assign head_acked_forwarded = (acked_write && (acked_write_flow == head_flow))
      || (acked_last && (acked_last_flow == head_flow));
  assign ack_sent_forwarded = (send_write && (send_flow == ack_flow))
      || (send_last_write && (send_last_flow == ack_flow));
  assign ack_acked_forwarded = (acked_write && (acked_write_flow == ack_flow))
      || (acked_last && (acked_last_flow == ack_flow));

  assign read_checked = {
    ack_valid && ack_acked_known_q && !ack_acked_forwarded,
    ack_valid && ack_sent_known_q && !ack_sent_forwarded,
    stage_fresh && head_acked_known_q && !head_acked_forwarded,
    stage_fresh && head_sent_known_q && !head_sent_forwarded
  };
  assign found_corrected = read_checked & read_corrected;
  assign found_double = read_checked & read_double;
  assign found_lost = read_checked & read_lost;

  // fences
  logic fence_head;
  logic fence_ack;

  assign head_lost  = found_lost[0] || found_lost[1];
  assign ack_lost   = found_lost[2] || found_lost[3];
  assign ack_fenced = fenced_q[ack_flow] || ack_lost;
  assign fence_head = head_lost && !fenced_q[head_flow];
  assign fence_ack  = ack_lost && !fenced_q[ack_flow];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced_q <= '0;
    end else begin
      if (head_lost) fenced_q[head_flow] <= 1'b1;
      if (ack_lost) fenced_q[ack_flow] <= 1'b1;
      if (fence_hit) fenced_q[reset_flow] <= 1'b1;
      if (reset_hit) fenced_q[reset_flow] <= 1'b0;
    end
  end

  // One start is reported per cycle. The start of an acknowledgement that meets the start of
  // a head waits a cycle, and a start that meets a waiting one takes its place.
  logic                start_waiting;
  logic [DETAIL_W-1:0] start_waiting_detail;
  logic [DETAIL_W-1:0] head_start_detail;
  logic [DETAIL_W-1:0] ack_start_detail;

  assign head_start_detail = DETAIL_W'({
    8'(head_dest), 4'(in_flit.hdr.cls), 1'b1, found_lost[0] ? TABLE_SENT : TABLE_ACKED
  });
  assign ack_start_detail = DETAIL_W'({
    8'(ack_flow[FLOW_W-1:CLASS_W]),
    4'(ack_flow[CLASS_W-1:0]),
    1'b1,
    found_lost[2] ? TABLE_SENT : TABLE_ACKED
  });

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_waiting <= 1'b0;
      start_waiting_detail <= '0;
    end else begin
      start_waiting <= start_waiting ? (fence_head || fence_ack) : (fence_head && fence_ack);
      if (start_waiting && fence_head) begin
        start_waiting_detail <= head_start_detail;
      end else if (fence_ack) begin
        start_waiting_detail <= ack_start_detail;
      end
    end
  end

  // statistics and errors
  logic protocol_found;

  assign protocol_found = flow_unexpected || pages_unexpected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.inc <= '0;
      stat.err <= '0;
      stat.err_seen <= '0;
    end else begin
      stat.inc <= '0;
      stat.inc[CNT_ADMIT_WAITS] <= INC_W'(rst_n && head_staged && !head_fits && !waited
                                          && !head_fenced);
      stat.inc[CNT_RX_DROPS] <= INC_W'(drop_go);
      stat.inc[CNT_OPEN_SENT] <= INC_W'(head_go && (head_mode == MODE_OPEN));
      stat.inc[CNT_ORDERED_SENT] <= INC_W'(head_go && (head_mode == MODE_ORDERED));
      stat.inc[CNT_SPACE_REQUESTS] <= INC_W'(ask_go);

      stat.inc[CNT_ECC_CORRECTED] <= INC_W'($countones(found_corrected));
      stat.inc[CNT_ECC_UNCORRECTED] <= INC_W'($countones(found_double));

      stat.err <= '0;
      stat.err_seen <= '0;
      stat.err_seen[ERR_ECC_SINGLE] <= (found_corrected != '0);
      stat.err_seen[ERR_ECC_DOUBLE] <= (found_double != '0);
      stat.err_seen[ERR_PROTOCOL] <= protocol_found;
      stat.err_seen[ERR_FLOW_FENCED] <= start_waiting || fence_head || fence_ack || drop_go;

      // A fence event goes ahead of the ecc kinds of its cycle, so that the event names the
      // flow.
      if (start_waiting || fence_head || fence_ack) begin
        stat.err.valid <= 1'b1;
        stat.err.kind  <= ERR_FLOW_FENCED;
        if (start_waiting) begin
          stat.err.detail <= start_waiting_detail;
        end else if (fence_head) begin
          stat.err.detail <= head_start_detail;
        end else begin
          stat.err.detail <= ack_start_detail;
        end
      end else if (drop_go) begin
        stat.err.valid  <= 1'b1;
        stat.err.kind   <= ERR_FLOW_FENCED;
        stat.err.detail <= DETAIL_W'({8'(head_dest), 4'(in_flit.hdr.cls), 4'(0)});
      end else if (found_corrected != '0) begin
        stat.err.valid <= 1'b1;
        stat.err.kind <= ERR_ECC_SINGLE;
        stat.err.detail <= DETAIL_W'({
          ECC_PLACE_TABLE, (found_corrected[0] || found_corrected[2]) ? TABLE_SENT : TABLE_ACKED
        });
      end else if (found_double != '0) begin
        stat.err.valid <= 1'b1;
        stat.err.kind <= ERR_ECC_DOUBLE;
        stat.err.detail <= DETAIL_W'({
          ECC_PLACE_TABLE, (found_double[0] || found_double[2]) ? TABLE_SENT : TABLE_ACKED
        });
      end else if (protocol_found) begin
        stat.err.valid <= 1'b1;
        stat.err.kind <= ERR_PROTOCOL;
        stat.err.detail <= DETAIL_W'({
          8'(msg_origin), 4'(msg_cls), flow_unexpected, pages_unexpected, msg_kind[1:0]
        });
      end
    end
  end

endmodule
