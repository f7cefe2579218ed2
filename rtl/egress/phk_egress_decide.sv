module phk_egress_decide
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter int unsigned NODES = 16,
    localparam int unsigned SOURCE_W = $clog2(NODES),
    localparam int unsigned FLOWS = NODES * NUM_CLASSES,
    localparam int unsigned FLOW_W = $clog2(FLOWS),
    localparam int unsigned INORDER_PAGES = inorder_pages(NODES),
    localparam int unsigned READY_COUNT_W = $clog2(READY_DEPTH + 1),
    localparam int unsigned ACK_COUNT_W = $clog2(ACK_DEPTH + 1)
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                       [     NODE_W-1:0]               node_id,
    input  logic                       [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    input  logic                       [     RATE_W-1:0]               c0_rate,
    input  logic                       [    BURST_W-1:0]               c0_burst,
    input  logic                                                       flow_reset_valid,
    input  logic                       [     FLOW_W-1:0]               flow_reset_flow,
           phk_egress_heads_if.decide                                  heads,
           phk_egress_admit_if.decide                                  admit,
           phk_egress_init_if.decide                                   init,
           phk_egress_ready_if.queue                                   ready,
           phk_egress_retire_if.decide                                 retire,
           phk_egress_port_if.decide                                   port,
           phk_ack_if.tx                                               ack_out,
    output logic                                                       protocol_error,
    output logic                                                       discarded,
    output logic                                                       discarded_fenced,
    output logic                       [   DETAIL_W-1:0]               detail,
    output logic                       [   DETAIL_W-1:0]               protocol_detail,
    output logic                       [     PAGE_W-1:0]               region_used,
    output logic                       [            1:0]               expected_corrected,
    output logic                       [            1:0]               expected_double,
    output logic                                                       fence_start
);

  // ordering state, with the expected numbers in RAM behind a flag per flow
  logic [FLOWS-1:0] expected_known_q;
  logic [NODES-1:0] slot_valid_q;
  logic [NODES-1:0] slot_waiting_q;
  logic [CLASS_W-1:0] slot_cls_q[NODES];
  logic [SEQ_W-1:0] slot_seq_q[NODES];
  logic [INORDER_DESCRIPTORS-1:0] pool_free_q;
  logic [PAGE_W-1:0] region_used_q;

  // flows fenced after their expected number was lost in both copies
  logic [FLOWS-1:0] fenced_q;
  logic [NUM_VCS-1:0] head_fenced;
  logic arrival_fenced;
  logic candidate_fenced;
  logic front_fenced;
  logic other_fenced;
  logic select_lost;
  logic select_void;
  logic fence_retire;
  logic [1:0] expected_read_corrected;
  logic [1:0] expected_read_double;
  logic [1:0] expected_read_lost;

  // age order of heads waiting at the front of their vc
  logic [NUM_VCS-1:0] pending_q;
  logic [NUM_VCS-1:0][NUM_VCS-1:0] older_q;

  landing_entry_t [NUM_VCS-1:0] head;
  logic [NUM_VCS-1:0] pending;
  logic [NUM_VCS-1:0] ranked;
  logic [NUM_VCS-1:0] pending_inorder;
  logic [NUM_VCS-1:0] pending_reserved;
  logic [NUM_VCS-1:0] class_first;
  logic [NUM_VCS-1:0] rise;
  logic chosen_valid;
  logic [VC_W-1:0] chosen_vc;
  logic [VC_W-1:0] reserved_vc;
  logic [NUM_VCS-1:0] reserved_grant;
  logic [NUM_VCS-1:0] reserved_others;
  logic take_reserved;
  logic [NUM_VCS-1:0] discard_request;
  logic contended;
  logic prefer_reserved_q;
  logic [VC_W-1:0] pending_vc;
  logic [NUM_VCS-1:0] pending_grant;
  logic [PAGE_W-1:0] region_free;
  logic pool_available;
  logic [POOL_W-1:0] pool_pick;
  logic chosen_fits;
  logic arrival_reserved;
  logic arrival_fits;

  // class tiers over the waiting in-order heads, charged a cycle after each decision
  localparam int unsigned BUCKET_W = BURST_W + 8 + 2;
  localparam int unsigned QUOTA_W = WEIGHT_W + 4;
  localparam int unsigned LOADED_PAGES = 16;
  localparam logic signed [QUOTA_W-1:0] QUOTA_FLOOR = -(1 << (QUOTA_W - 2));

  logic signed [BUCKET_W-1:0] bucket_q;
  logic signed [BUCKET_W-1:0] bucket_next;
  logic signed [BUCKET_W-1:0] bucket_cap;
  logic signed [BUCKET_W-1:0] class0_cost;
  logic bucket_ready;
  logic bucket_holds;
  logic in_profile;
  logic class0_wait;
  logic charge_bucket;
  logic pick_profile;
  logic signed [QUOTA_W-1:0] quota_q[NUM_CLASSES];
  logic signed [QUOTA_W-1:0] quota_next[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] positive_q;
  logic [NUM_CLASSES-1:0] positive_next;
  logic [NUM_CLASSES-1:0] refill_positive_q;
  logic [NUM_CLASSES-1:0] refill_positive_next;
  logic [CLASS_W-1:0] pointer_q;
  logic [CLASS_W-1:0] pointer_next;
  logic charge_q;
  logic charge_bucket_q;
  logic [CLASS_W-1:0] charge_cls_q;
  logic [LEN_W-1:0] charge_len_q;
  logic hold_q;
  logic hold_profile_q;
  logic [CLASS_W-1:0] hold_cls_q;
  logic hold_keep;
  logic [NUM_CLASSES-1:0] class_request;
  logic [NUM_CLASSES-1:0] class_active;
  logic [NUM_CLASSES-1:0] candidates;
  logic [CLASS_W-1:0] chosen_cls;
  logic [CLASS_W-1:0] picked_cls;
  logic chosen_profile;
  logic overtake;
  logic [NUM_CLASSES-1:0] weight_set;
  logic [NUM_CLASSES-1:0] weight_set_q;
  logic bucket_full_q;
  logic [NUM_CLASSES-1:0] eligible;
  logic [NUM_CLASSES-1:0] refill_set;
  logic [NUM_CLASSES-1:0] weighted;
  logic [NUM_CLASSES-1:0] pick;
  logic refill;
  logic loaded;

  logic take;
  logic take_front;
  logic [VC_W-1:0] take_vc;
  landing_entry_t chosen_head;
  landing_entry_t front_head;
  landing_entry_t other_head;
  // verilator lint_off UNUSEDSIGNAL
  // the bypass takes the control fields from the arrival, so those of the candidate go unused
  landing_entry_t candidate;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // the destination and route of a landed head are not needed past the router
  header_t hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic [SOURCE_W-1:0] source;
  logic reserved;
  logic selected_in_sequence;
  logic in_sequence;
  logic to_slot;
  logic [FLOW_W-1:0] flow;
  logic expected_write;
  logic [SEQ_W-1:0] expected_next;

  // reserved head chosen a cycle ahead, so its expected number is read in time
  logic select_valid_q;
  logic [VC_W-1:0] select_vc_q;
  logic reserved_ready;
  logic select_load;
  logic [FLOW_W-1:0] keep_flow;
  logic [FLOW_W-1:0] other_flow;
  logic [FLOW_W-1:0] select_flow;
  logic [FLOW_W-1:0] select_flow_q;
  logic select_known_q;
  logic [SEQ_W-1:0] select_read;
  logic [SEQ_W-1:0] select_expected;
  logic write_last_q;
  logic [FLOW_W-1:0] write_last_flow_q;
  logic [SEQ_W-1:0] write_last_seq_q;
  logic write_prev_q;
  logic [FLOW_W-1:0] write_prev_flow_q;
  logic [SEQ_W-1:0] write_prev_seq_q;
  logic select_last_hit;
  logic select_prev_hit;
  logic check_prev_hit;

  // unreserved heads are checked against the table a cycle after their decision
  logic check_q;
  logic [SEQ_W-1:0] check_seq_q;
  logic check_known_q;
  logic check_fenced_q;
  logic [DETAIL_W-1:0] check_detail_q;
  logic [SEQ_W-1:0] check_read;
  logic [SEQ_W-1:0] check_expected;
  logic promote;
  logic [DESC_W-1:0] slot_desc;
  logic [DESC_W-1:0] pool_desc;
  ack_msg_t head_ack;
  ack_msg_t slot_ack;

  // output stage
  logic discard;
  logic output_idle;
  logic head_wait;
  logic bypass_valid;

  // queue pushes
  logic [1:0] ready_push;
  ready_entry_t [1:0] ready_data;
  logic [1:0] ack_push;
  ack_msg_t [1:0] ack_data;

  assign discard = port.discard;
  assign output_idle = port.idle;
  assign port.head_wait = head_wait;
  assign port.bypass_valid = bypass_valid;

  // waiting heads, either at the front or right behind the tail being written
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      head[v] = admit.vc_idle[v] ? heads.front[v] : heads.second[v];
      head_fenced[v] = fenced_q[{head[v].hdr.src[SOURCE_W-1:0], head[v].hdr.cls}];
      pending[v] = heads.front_valid[v] && (admit.vc_idle[v] ? heads.front[v].ctrl.ftype[0] :
          (admit.vc_lookahead[v] && heads.front[v].ctrl.ftype[1] && heads.second_valid[v] &&
           heads.second[v].ctrl.ftype[0]));
      pending_inorder[v] = pending[v] && (head[v].hdr.mode != MODE_RESERVED);
      pending_reserved[v] = pending[v] && (head[v].hdr.mode == MODE_RESERVED);
      rise[v] = pending[v] && !pending_q[v];
    end
  end

  // A head is ranked from its second pending cycle, once its age row is written. Heads that
  // became pending this cycle are younger than every ranked one, and among themselves the
  // lower vc counts as older, as in the age row update.
  always_comb begin
    ranked = pending_inorder & pending_q;
    for (int v = 0; v < NUM_VCS; v++) begin
      int   w;
      logic other_older;
      w = v ^ 1;
      if (ranked[w] && ranked[v]) other_older = older_q[w][v];
      else if (ranked[w] || ranked[v]) other_older = ranked[w];
      else other_older = (w < v);
      class_first[v] = pending_inorder[v] && !(pending_inorder[w] && other_older);
    end
  end

  // class tiers
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_request[c] = pending_inorder[2*c] || pending_inorder[2*c+1];
      class_active[c] = class_request[c] || (heads.front_valid[2*c+:2] != '0) ||
          (admit.vc_idle[2*c+:2] != 2'b11);
      weight_set[c] = (class_weight[c] != '0);
    end
    candidates = loaded ? class_active : class_request;
    eligible   = candidates & positive_q;
    refill_set = candidates & refill_positive_q;
    weighted   = candidates & weight_set_q;
  end

  function automatic logic [NUM_CLASSES-1:0] rotate_pick(logic [NUM_CLASSES-1:0] set,
                                                         logic [CLASS_W-1:0] start);
    logic [NUM_CLASSES-1:0] result;
    result = '0;
    for (int offset = NUM_CLASSES - 1; offset >= 0; offset--) begin
      logic [CLASS_W-1:0] cls;
      cls = start + CLASS_W'(offset);
      if (set[cls]) begin
        result = '0;
        result[cls] = 1'b1;
      end
    end
    return result;
  endfunction

  // A class 0 head is in profile when the bucket holds its whole length, or is full for a
  // packet longer than the burst, and the bucket may then go into debt. The bucket is charged
  // a cycle after the decision, so it is not used in that cycle. The full flag and the weight
  // flags are registered to keep the configuration inputs off the decision path, so a new
  // C0_BURST or CLASS_WEIGHT takes effect a cycle later.
  assign bucket_cap = BUCKET_W'({c0_burst, 8'd0});
  assign class0_cost = BUCKET_W'({head[class_first[0]?0 : 1].hdr.len, 8'd0});
  assign bucket_ready = !(charge_q && charge_bucket_q);
  assign bucket_holds = (bucket_q >= class0_cost) || bucket_full_q;

  assign in_profile = class_request[0] && bucket_ready && bucket_holds;

  // At a loaded port class 0 also takes the first tier while a landing VC of its own is busy
  // and the bucket is above zero, and is then held for its next head. Its landing VCs are
  // mostly writing admitted packets, so waiting for a head at the moment of the decision
  // would leave the bucket gain unused. The wait only blocks in-order takes and sets the
  // hold, which keeps it out of the class pick ahead of the take.
  assign class0_wait = !hold_q && bucket_ready && loaded && class_active[0] &&
      !class_request[0] && (bucket_q > 0);

  // When no requesting class has quota left every quota is refilled. While the region holds
  // enough admitted flits a refill that frees no class costs a decision cycle and no port
  // cycle, which keeps the shares exact for packets longer than the weights.
  assign loaded = (region_used_q >= PAGE_W'(LOADED_PAGES));

  always_comb begin
    pick = '0;
    pick_profile = 1'b0;
    refill = 1'b0;
    if (!hold_q && (candidates != '0)) begin
      if (in_profile) begin
        pick = NUM_CLASSES'(1);
        pick_profile = 1'b1;
      end else if (eligible != '0) begin
        pick = rotate_pick(eligible, pointer_q);
      end else begin
        refill = 1'b1;
        if (refill_set != '0) begin
          pick = rotate_pick(refill_set, pointer_q);
        end else if (weighted == '0) begin
          pick = rotate_pick(candidates, pointer_q);
        end else if (!loaded) begin
          pick = rotate_pick(weighted, pointer_q);
        end
      end
    end
  end

  // The chosen class is held until its head is admitted, so the pages freed meanwhile are kept
  // for it. While the region holds enough admitted flits the port also waits for the next head
  // of a class that still has a packet in its landing buffers, because at a loaded port most
  // landing VCs are busy with admitted packets and the weighted class would otherwise rarely
  // have a head waiting when the decision is made. A class 0 head in profile is taken during
  // that wait, so the bucket does not overflow behind it.
  assign overtake = hold_q && !class_request[hold_cls_q] && in_profile;

  always_comb begin
    picked_cls = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (pick[c]) picked_cls = CLASS_W'(c);
    end
    if (overtake) chosen_cls = '0;
    else if (hold_q) chosen_cls = hold_cls_q;
    else chosen_cls = picked_cls;
    chosen_profile = overtake || (hold_q ? hold_profile_q : pick_profile);
    chosen_valid = (hold_q || (pick != '0)) && class_request[chosen_cls] && !class0_wait;
    chosen_vc = class_first[2*chosen_cls] ? VC_W'(2 * chosen_cls) : VC_W'(2 * chosen_cls + 1);
    hold_keep = hold_q ? (class_active[hold_cls_q] && (loaded || class_request[hold_cls_q])) :
        ((pick != '0) || class0_wait);
  end

  assign reserved_ready = select_valid_q && pending_reserved[select_vc_q];
  assign select_load = !reserved_ready || take_reserved;

  always_comb begin
    reserved_others = pending_reserved;
    if (select_valid_q) begin
      reserved_others[select_vc_q] = 1'b0;
    end
  end

  phk_rr_arb #(
      .N(NUM_VCS)
  ) u_reserved_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (reserved_others),
      .update(select_load),
      .grant (reserved_grant)
  );

  // reserved heads leave discard through the selection too
  assign discard_request = pending & ~pending_reserved;

  phk_rr_arb #(
      .N(NUM_VCS)
  ) u_discard_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (discard_request),
      .update(take && discard && take_front && !take_reserved),
      .grant (pending_grant)
  );

  always_comb begin
    reserved_vc = '0;
    pending_vc  = '0;
    for (int v = NUM_VCS - 1; v >= 0; v--) begin
      if (reserved_grant[v]) reserved_vc = VC_W'(v);
      if (pending_grant[v]) pending_vc = VC_W'(v);
    end
  end

  // region and descriptor room
  always_comb begin
    pool_pick = '0;
    for (int d = INORDER_DESCRIPTORS - 1; d >= 0; d--) begin
      if (pool_free_q[d]) pool_pick = POOL_W'(d);
    end
  end

  assign pool_available = |pool_free_q;
  assign region_free = PAGE_W'(INORDER_PAGES) - region_used_q;
  assign chosen_head = head[chosen_vc];
  assign chosen_fits = pool_available && (chosen_head.pages <= region_free);
  assign arrival_reserved = (heads.arrival.hdr.mode == MODE_RESERVED);
  assign arrival_fits = pool_available && (heads.arrival.pages <= region_free);

  // in-order and reserved heads take turns when both are ready, so neither starves
  assign contended = reserved_ready && (discard ? (|discard_request) : (chosen_valid && chosen_fits));

  // Candidate choice, one head per cycle. A reserved head arriving on the link waits in
  // its landing buffer for the selection, because its expected number is not read yet.
  always_comb begin
    take = 1'b0;
    take_front = 1'b0;
    take_reserved = 1'b0;
    take_vc = heads.arrival_vc;
    if (retire.ack_room) begin
      if (discard) begin
        if ((|discard_request) && !(contended && prefer_reserved_q)) begin
          take = 1'b1;
          take_front = 1'b1;
          take_vc = pending_vc;
        end else if (reserved_ready) begin
          take = 1'b1;
          take_front = 1'b1;
          take_vc = select_vc_q;
          take_reserved = 1'b1;
        end else if (heads.arrival_head && !arrival_reserved) begin
          take = 1'b1;
        end
      end else if (chosen_valid && chosen_fits && !(contended && prefer_reserved_q)) begin
        take = 1'b1;
        take_front = 1'b1;
        take_vc = chosen_vc;
      end else if (reserved_ready) begin
        take = 1'b1;
        take_front = 1'b1;
        take_vc = select_vc_q;
        take_reserved = 1'b1;
      end else if (heads.arrival_head && !arrival_reserved && !(|pending_inorder) && arrival_fits &&
                   !hold_q && (class0_wait ? (heads.arrival.hdr.cls == '0) :
                   ((pick == '0) || pick[heads.arrival.hdr.cls]))) begin
        take = 1'b1;
      end
    end
  end

  assign head_wait = chosen_valid && !chosen_fits && !discard;

  // The taken head is selected from the three it can be before the take is known, so
  // only the last choice waits for the room check. A head from the selection register is
  // taken whenever one is ready and the decision takes neither the chosen nor a discarded
  // head, so that choice needs no take.
  assign front_head = discard ? head[pending_vc] : chosen_head;
  assign other_head = (retire.ack_room && reserved_ready) ? head[select_vc_q] : heads.arrival;
  assign candidate = (take_front && !take_reserved) ? front_head : other_head;
  assign arrival_fenced = fenced_q[{heads.arrival.hdr.src[SOURCE_W-1:0], heads.arrival.hdr.cls}];
  assign front_fenced = discard ? head_fenced[pending_vc] : head_fenced[chosen_vc];
  assign other_fenced = (retire.ack_room && reserved_ready) ? head_fenced[select_vc_q] : arrival_fenced;
  assign candidate_fenced = (take_front && !take_reserved) ? front_fenced : other_fenced;
  assign hdr = candidate.hdr;
  assign source = hdr.src[SOURCE_W-1:0];
  assign reserved = (hdr.mode == MODE_RESERVED);
  assign flow = {source, hdr.cls};

  // An unreserved head always carries the expected number (the admission rules guarantee
  // it), so only a reserved head needs the table in its decision. A reserved head is only
  // ever taken from the selection register, so its number is compared before the take, to
  // keep the compare off the end of the decision path.
  assign selected_in_sequence = (head[select_vc_q].hdr.seq == select_expected);

  // A reserved head whose expected number is lost, or whose flow is fenced, is retired at its
  // decision with both acknowledgements, because it cannot be told whether it is expected.
  assign select_lost = select_known_q && !select_last_hit && !select_prev_hit &&
      expected_read_lost[0];
  assign select_void = fenced_q[select_flow_q] || select_lost;
  assign fence_retire = take_reserved && select_void;
  assign fence_start = fence_retire && !fenced_q[select_flow_q];

  assign in_sequence = !take_reserved || selected_in_sequence || select_void;
  // a reserved head that is not yet expected is stored in its slot even in discard
  assign to_slot = take_reserved && !selected_in_sequence && !select_void;
  assign expected_write = take && (!reserved || in_sequence) && !fence_retire;
  assign expected_next = promote ? hdr.seq + SEQ_W'(2) : hdr.seq + 1'b1;
  assign slot_desc = DESC_W'(INORDER_DESCRIPTORS) + DESC_W'(source);
  assign pool_desc = DESC_W'(pool_pick);

  // after an in-order append the slot of the same source is promoted if it holds the next
  // number
  assign promote = take && !reserved && in_sequence && slot_valid_q[source] &&
      slot_waiting_q[source] && (slot_cls_q[source] == hdr.cls) &&
      (slot_seq_q[source] == hdr.seq + 1'b1);

  always_comb begin
    head_ack = '0;
    head_ack.dest = hdr.src;
    head_ack.acker = node_id;
    head_ack.cls = hdr.cls;
    head_ack.mode = hdr.mode;
    head_ack.kind = (reserved && (discard || fence_retire)) ? ACK_BOTH : ACK_SEQUENCED;
    slot_ack = head_ack;
    slot_ack.mode = MODE_RESERVED;
    slot_ack.kind = ACK_SEQUENCED;
  end

  // decision outputs
  always_comb begin
    admit.valid = take;
    admit.vc = take_vc;
    admit.desc = reserved ? slot_desc : pool_desc;
    admit.store = (!discard && !fence_retire) || to_slot;
    init.valid = take && admit.store;
    init.desc = admit.desc;
    init.pages = candidate.pages;
    init.src = hdr.src;
    init.cls = hdr.cls;

    ready_push = '0;
    ready_data = '0;
    ready_data[0].desc = admit.desc;
    ready_data[0].bypass = !take_front && !reserved && output_idle && !arrival_fenced;
    ready_data[0].whole = ready_data[0].bypass && heads.arrival.ctrl.ftype[1];
    ready_data[0].drop = candidate_fenced;
    ready_data[1].desc = slot_desc;
    // A slot promoted in discard is queued as a drop, so the reader retires it and frees its
    // pages even when the port has left discard by then.
    ready_data[1].drop = discard;
    ack_push = '0;
    ack_data[0] = head_ack;
    ack_data[1] = slot_ack;
    discarded = 1'b0;

    if (take) begin
      if (!discard && !fence_retire && (!reserved || in_sequence)) begin
        ready_push[0] = 1'b1;
      end
      if (!reserved || in_sequence) begin
        ack_push[0] = 1'b1;
      end
      if (promote) begin
        ack_push[1]   = 1'b1;
        ready_push[1] = 1'b1;
      end
      if ((discard && !to_slot) || fence_retire) begin
        discarded = 1'b1;
      end
    end

    // only a head straight off the link goes past the store, since a landed payload is
    // read a cycle late
    bypass_valid = take && !take_front && !discard && !reserved && output_idle && !arrival_fenced;
  end

  assign detail = {8'(hdr.src), 4'(hdr.cls), hdr.seq[3:0]};

  // A head retired for a flow fenced before its decision reports the fence, while the head
  // that starts the fence reports its drop as well.
  assign discarded_fenced = discarded && candidate_fenced;
  assign retire.query_cls = slot_cls_q[retire.query_src[SOURCE_W-1:0]];

  // Expected numbers. Both possible selections are looked up before the decision picks
  // one, to keep the table reads off the end of the decision path. The tables are written a
  // cycle after the decision from the write_last registers, to keep the SECDED encoder off
  // the decision path, so every read forwards the two writes it cannot see yet.
  assign keep_flow = {head[select_vc_q].hdr.src[SOURCE_W-1:0], head[select_vc_q].hdr.cls};
  assign other_flow = {head[reserved_vc].hdr.src[SOURCE_W-1:0], head[reserved_vc].hdr.cls};
  assign select_flow = select_load ? other_flow : keep_flow;

  logic [1:0] expected_checked;

  phk_ram_ecc #(
      .WIDTH        (SEQ_W),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_expected_select (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (write_last_q),
      .wr_addr     (write_last_flow_q),
      .wr_data     (write_last_seq_q),
      .rd_en       (1'b1),
      .rd_addr     (select_flow),
      .rd_data     (select_read),
      .rd_check    (expected_checked[0]),
      .rd_corrected(expected_read_corrected[0]),
      .rd_double   (expected_read_double[0]),
      .rd_lost     (expected_read_lost[0])
  );

  phk_ram_ecc #(
      .WIDTH        (SEQ_W),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_expected_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (write_last_q),
      .wr_addr     (write_last_flow_q),
      .wr_data     (write_last_seq_q),
      .rd_en       (take && !reserved),
      .rd_addr     (flow),
      .rd_data     (check_read),
      .rd_check    (expected_checked[1]),
      .rd_corrected(expected_read_corrected[1]),
      .rd_double   (expected_read_double[1]),
      .rd_lost     (expected_read_lost[1])
  );

  // forwarding hits
  assign select_last_hit = write_last_q && (write_last_flow_q == select_flow_q);
  assign select_prev_hit = write_prev_q && (write_prev_flow_q == select_flow_q);
  assign check_prev_hit = write_prev_q && (write_prev_flow_q == write_last_flow_q);

  // Read errors count only for words taken from the RAM. The selection copy is read every
  // cycle, so its errors count only in a reserved decision.

  assign expected_checked = {
    check_q && check_known_q && !check_prev_hit,
    take && reserved && select_known_q && !select_last_hit && !select_prev_hit
  };
  assign expected_corrected = expected_checked & expected_read_corrected;
  assign expected_double = expected_checked & expected_read_double;

  // the newer write wins when both name the flow
  always_comb begin
    if (select_last_hit) select_expected = write_last_seq_q;
    else if (select_prev_hit) select_expected = write_prev_seq_q;
    else select_expected = select_known_q ? select_read : '0;
  end

  // The check read misses only the write of the decision before, which is still in
  // write_prev. The flow of the checked head is in write_last_flow_q whether it wrote or not.
  always_comb begin
    if (check_prev_hit) check_expected = write_prev_seq_q;
    else check_expected = check_known_q ? check_read : '0;
  end

  // The check skips a fenced flow, and a lost word, which the checked head has already
  // rewritten with its own number.
  assign protocol_error = check_q && !check_fenced_q &&
      !(check_known_q && !check_prev_hit && expected_read_lost[1]) &&
      (check_seq_q != check_expected);
  assign protocol_detail = check_detail_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
      select_vc_q <= '0;
      write_last_q <= 1'b0;
      write_prev_q <= 1'b0;
      check_q <= 1'b0;
    end else begin
      if (select_load) begin
        select_valid_q <= |reserved_others;
        select_vc_q <= reserved_vc;
      end
      write_last_q <= expected_write;
      write_prev_q <= write_last_q;
      check_q <= take && !reserved;
    end
  end

  always_ff @(posedge clk) begin
    select_flow_q <= select_flow;
    select_known_q <= select_load ? expected_known_q[other_flow] : expected_known_q[keep_flow];
    write_last_flow_q <= flow;
    write_last_seq_q <= expected_next;
    write_prev_flow_q <= write_last_flow_q;
    write_prev_seq_q <= write_last_seq_q;
    check_seq_q <= hdr.seq;
    check_known_q <= expected_known_q[flow];
    check_fenced_q <= candidate_fenced;
    check_detail_q <= detail;
  end
  assign region_used = region_used_q;

  // tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_known_q <= '0;
      fenced_q <= '0;
      slot_valid_q <= '0;
      slot_waiting_q <= '0;
      pool_free_q <= '1;
      region_used_q <= '0;
    end else begin
      if (retire.slot_valid) begin
        slot_valid_q[retire.slot_src[SOURCE_W-1:0]] <= 1'b0;
      end
      if (retire.pool_valid) begin
        pool_free_q[retire.pool_id] <= 1'b1;
      end
      region_used_q <= region_used_q - retire.region +
          ((take && !discard && !reserved) ? candidate.pages : '0);

      if (expected_write) begin
        expected_known_q[flow] <= 1'b1;
      end
      if (fence_start) begin
        fenced_q[flow] <= 1'b1;
      end

      // a flow reset restarts the flow at expected number 0 and lifts its fence
      if (flow_reset_valid) begin
        expected_known_q[flow_reset_flow] <= 1'b0;
        fenced_q[flow_reset_flow] <= 1'b0;
      end

      if (take) begin
        if (reserved) begin
          if (!fence_retire && (!in_sequence || !discard)) begin
            slot_valid_q[source] <= 1'b1;
            slot_waiting_q[source] <= !in_sequence;
            slot_cls_q[source] <= hdr.cls;
            slot_seq_q[source] <= hdr.seq;
          end
        end else begin
          if (!discard) begin
            pool_free_q[pool_pick] <= 1'b0;
          end
          if (promote) begin
            slot_waiting_q[source] <= 1'b0;
          end
        end
      end
    end
  end

  // Class state. A decision is charged in the next cycle, so a class can overdraw its quota by
  // one packet, and the debt is carried into the next round.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic signed [QUOTA_W-1:0] weight;
      logic signed [QUOTA_W-1:0] kept;
      logic signed [QUOTA_W-1:0] filled;
      logic signed [QUOTA_W-1:0] cost;
      weight = QUOTA_W'(class_weight[c]);
      kept   = quota_q[c];
      filled = kept + weight;
      if (filled > weight) filled = weight;
      cost = (charge_q && !charge_bucket_q && (charge_cls_q == CLASS_W'(c))) ?
          QUOTA_W'(charge_len_q) : '0;
      kept = kept - cost;
      filled = filled - cost;
      if (kept < QUOTA_FLOOR) kept = QUOTA_FLOOR;
      if (filled < QUOTA_FLOOR) filled = QUOTA_FLOOR;
      quota_next[c] = (refill && !class0_wait) ? filled : kept;
      positive_next[c] = (quota_next[c] > 0);
      refill_positive_next[c] = (quota_next[c] + weight > 0);
    end

    pointer_next = pointer_q;
    if (charge_q && !charge_bucket_q) begin
      pointer_next = positive_next[charge_cls_q] ? charge_cls_q : charge_cls_q + 1'b1;
    end
  end

  // the bucket fills with every flit the port sends, so a slow sink does not widen class 0
  always_comb begin
    logic signed [BUCKET_W-1:0] filled;
    logic signed [BUCKET_W-1:0] gain;
    logic signed [BUCKET_W-1:0] cost;
    gain   = port.flit ? BUCKET_W'(c0_rate) : '0;
    cost   = (charge_q && charge_bucket_q) ? BUCKET_W'({charge_len_q, 8'd0}) : '0;
    filled = bucket_q + gain;
    if (filled > bucket_cap) filled = bucket_cap;
    bucket_next = filled - cost;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bucket_q <= BUCKET_W'({c0_burst, 8'd0});
      bucket_full_q <= 1'b1;
      weight_set_q <= weight_set;
      quota_q <= '{default: '0};
      positive_q <= '0;
      refill_positive_q <= weight_set;
      pointer_q <= '0;
      charge_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      bucket_q <= bucket_next;
      bucket_full_q <= (bucket_next >= bucket_cap);
      weight_set_q <= weight_set;
      quota_q <= quota_next;
      positive_q <= positive_next;
      refill_positive_q <= refill_positive_next;
      pointer_q <= pointer_next;
      charge_q <= take && !discard && !fence_retire;
      hold_q <= hold_keep && !discard && (overtake || !(take && !take_reserved));
    end
  end

  // a class 0 head is charged to the bucket whenever the bucket holds it, even if the round
  // robin chose it, so the gain is not lost while the bucket is full
  assign charge_bucket = take_front && !take_reserved && (chosen_cls == '0) &&
      (chosen_profile || (bucket_ready && bucket_holds));

  always_ff @(posedge clk) begin
    charge_bucket_q <= charge_bucket;
    charge_cls_q <= hdr.cls;
    charge_len_q <= hdr.len;
    if (!hold_q) begin
      hold_cls_q <= class0_wait ? '0 : picked_cls;
      hold_profile_q <= class0_wait || pick_profile;
    end
  end

  // age matrix and pending flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      older_q <= '0;
      prefer_reserved_q <= 1'b0;
    end else begin
      pending_q <= pending;
      if (contended && take) begin
        prefer_reserved_q <= !prefer_reserved_q;
      end
      for (int a = 0; a < NUM_VCS; a++) begin
        for (int b = 0; b < NUM_VCS; b++) begin
          if (rise[a] && rise[b]) begin
            older_q[a][b] <= (a < b);
          end else if (rise[b]) begin
            older_q[a][b] <= 1'b1;
          end else if (rise[a]) begin
            older_q[a][b] <= 1'b0;
          end
        end
      end
    end
  end

  // The ready and acknowledgement queues belong to this unit because the decision pushes
  // into both in the cycle it is made. Kept outside, the path from a landing or writer
  // register through the decision would cross two unit boundaries, and a unit layout
  // charges it both port budgets.

  // push registers
  // The decision ends at these few flops instead of the write enables and data selects of
  // every queue entry, and they are written into the queues a cycle later. The heads, counts
  // and read-ahead entries below look through them, so the reader and the ack port see
  // each queue in the same cycle as without the registers.
  logic [1:0] ready_push_q;
  ready_entry_t [1:0] ready_data_q;
  logic [2:0] ack_push_q;
  ack_msg_t [2:0] ack_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_push_q <= '0;
      ack_push_q   <= '0;
    end else begin
      ready_push_q <= ready_push;
      ack_push_q   <= {retire.ack_valid, ack_push};
    end
  end

  always_ff @(posedge clk) begin
    ready_data_q <= ready_data;
    ack_data_q   <= {retire.ack, ack_data};
  end

  // ready queue behind its push register
  logic ready_pushed_valid;
  ready_entry_t ready_pushed_first;
  ready_entry_t ready_pushed_second;
  logic [1:0] ready_pushed_count;
  logic ready_pop_pushed;
  logic [1:0] ready_drain;
  logic ready_held_pop;
  ready_entry_t ready_held_head;
  logic ready_held_empty;
  logic ready_held_next_valid;
  ready_entry_t ready_held_next;
  logic [READY_COUNT_W-1:0] ready_held_count;

  always_comb begin
    ready_pushed_count  = '0;
    ready_pushed_first  = ready_data_q[0];
    ready_pushed_second = ready_data_q[1];
    for (int i = 1; i >= 0; i--) begin
      if (ready_push_q[i]) ready_pushed_first = ready_data_q[i];
    end
    for (int i = 0; i < 2; i++) begin
      ready_pushed_count = ready_pushed_count + 2'(ready_push_q[i]);
    end
  end

  assign ready_pushed_valid = |ready_push_q;
  assign ready.empty = ready_held_empty && !ready_pushed_valid;
  assign ready.head = ready_held_empty ? ready_pushed_first : ready_held_head;
  assign ready.count = ready_held_count + READY_COUNT_W'(ready_pushed_count);

  // A head popped straight from the push register is never written into the queue.
  assign ready_held_pop = ready.pop && !ready_held_empty;
  assign ready_pop_pushed = ready.pop && ready_held_empty && ready_pushed_valid;
  always_comb begin
    ready_drain = ready_push_q;
    if (ready_pop_pushed) begin
      if (ready_push_q[0]) ready_drain[0] = 1'b0;
      else ready_drain[1] = 1'b0;
    end
  end

  // The read-ahead entry may come from the push register too, because it is held there and
  // so stays off the decision path.
  always_comb begin
    ready.next_valid = ready_held_next_valid;
    ready.next = ready_held_next;
    if (ready_held_empty) begin
      ready.next_valid = (ready_pushed_count > 2'(ready_pop_pushed));
      ready.next = ready_pop_pushed ? ready_pushed_second : ready_pushed_first;
    end else if (ready_held_pop && (ready_held_count == READY_COUNT_W'(1))) begin
      ready.next_valid = ready_pushed_valid;
      ready.next = ready_pushed_first;
    end
  end

  phk_egress_queue #(
      .WIDTH ($bits(ready_entry_t)),
      .DEPTH (READY_DEPTH),
      .PUSHES(2)
  ) u_ready (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ready_drain),
      .push_data (ready_data_q),
      .pop       (ready_held_pop),
      .pop_data  (ready_held_head),
      .next_valid(ready_held_next_valid),
      .next_data (ready_held_next),
      .empty     (ready_held_empty),
      .count     (ready_held_count)
  );

  // acknowledgement queue behind its push register, in the same order as the pushes
  logic ack_pop;
  logic ack_empty;
  ack_msg_t ack_head;
  logic [2:0] ack_first_onehot;
  ack_msg_t ack_pushed_first;
  logic ack_pushed_valid;
  logic ack_pop_pushed;
  logic [2:0] ack_drain;
  logic ack_held_pop;
  ack_msg_t ack_held_head;
  logic ack_held_empty;
  logic [ACK_COUNT_W-1:0] ack_count_q;

  always_comb begin
    ack_first_onehot = '0;
    ack_pushed_first = ack_data_q[0];
    for (int i = 2; i >= 0; i--) begin
      if (ack_push_q[i]) begin
        ack_first_onehot = 3'(1) << i;
        ack_pushed_first = ack_data_q[i];
      end
    end
  end

  assign ack_pushed_valid = |ack_push_q;
  assign ack_empty = ack_held_empty && !ack_pushed_valid;
  assign ack_head = ack_held_empty ? ack_pushed_first : ack_held_head;
  assign ack_pop = ack_out.valid && ack_out.ready;
  assign ack_out.valid = !ack_empty;
  assign ack_out.msg = ack_head;
  assign ack_held_pop = ack_pop && !ack_held_empty;
  assign ack_pop_pushed = ack_pop && ack_held_empty && ack_pushed_valid;
  assign ack_drain = ack_push_q & ~(ack_first_onehot &{3{ack_pop_pushed}});

  // The count of the queue and its push register is kept in one register, so the room check
  // needs no adder ahead of the decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_count_q <= '0;
    end else begin
      ack_count_q <= ack_count_q + ACK_COUNT_W'(retire.ack_valid) +
          ACK_COUNT_W'(ack_push[0]) + ACK_COUNT_W'(ack_push[1]) -
          ACK_COUNT_W'(ack_pop && !ack_empty);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // acknowledgements are never read ahead, and the room check keeps its own count
  logic ack_held_next_valid;
  ack_msg_t ack_held_next;
  logic [ACK_COUNT_W-1:0] ack_held_count;
  // verilator lint_on UNUSEDSIGNAL

  // the ack mesh always drains, so a full acknowledgement queue stalls decisions only
  // briefly
  phk_egress_queue #(
      .WIDTH ($bits(ack_msg_t)),
      .DEPTH (ACK_DEPTH),
      .PUSHES(3)
  ) u_acks (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ack_drain),
      .push_data (ack_data_q),
      .pop       (ack_held_pop),
      .pop_data  (ack_held_head),
      .next_valid(ack_held_next_valid),
      .next_data (ack_held_next),
      .empty     (ack_held_empty),
      .count     (ack_held_count)
  );

  assign retire.ack_room = (ack_count_q <= ACK_COUNT_W'(ACK_DEPTH - 3));

endmodule
