module phk_egress_decide
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter int unsigned NODES = 16,
    parameter int unsigned DESCS = DESCRIPTORS,
    localparam int unsigned SOURCE_W = $clog2(NODES),
    localparam int unsigned FLOWS = NODES * NUM_CLASSES,
    localparam int unsigned FLOW_W = $clog2(FLOWS),
    localparam int unsigned INDEX_W = $clog2(DESCS),
    localparam int unsigned COUNT_W = $clog2(DESCS + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                       [  NODE_W-1:0] node_id,
    input  logic                                      flow_reset_valid,
    input  logic                       [  FLOW_W-1:0] flow_reset_flow,
           phk_egress_heads_if.decide                 heads,
           phk_egress_admit_if.decide                 admit,
           phk_egress_init_if.decide                  init,
           phk_egress_ready_if.decide                 ready,
           phk_egress_retire_if.decide                retire,
           phk_egress_port_if.decide                  port,
    input  logic                                      grant_valid,
    input  space_msg_t                                grant_msg,
    output logic                                      grant_taken,
    input  logic                                      wanted,
    input  logic                       [SOURCE_W-1:0] chosen_source,
    output logic                                      wanted_sent,
    output logic                       [SOURCE_W-1:0] wanted_source,
           phk_space_if.tx                            space_out,
    output logic                                      retired,
    output logic                                      retired_fenced,
    output logic                                      protocol_error,
    output logic                       [DETAIL_W-1:0] detail,
    output logic                       [         1:0] expected_corrected,
    output logic                       [         1:0] expected_double,
    output logic                                      fence_start
);

  typedef struct packed {
    logic              valid;
    logic [FLOW_W-1:0] flow;
    logic [SEQ_W-1:0]  seq;
  } expected_write_t;

  // per flow state in flops: entry written yet, bank of the newest word, fence, epoch
  logic [FLOWS-1:0] known_q;
  logic [FLOWS-1:0] bank_q;
  logic [FLOWS-1:0] fenced_q;
  logic [FLOWS-1:0] epoch_q;

  // per descriptor: free, flow, length and number, and the waiting state
  logic [DESCS-1:0] free_q;
  logic [FLOW_W-1:0] flow_q[DESCS];
  logic [LEN_W-1:0] len_q[DESCS];
  logic [SEQ_W-1:0] seq_q[DESCS];
  logic [DESCS-1:0] waiting_q;
  logic [DESCS-1:0] due_q;
  logic [DESCS-1:0] flush_q;
  logic [DESCS-1:0] flush_fenced_q;

  // heads waiting at the front of their vc
  landing_entry_t [NUM_VCS-1:0] head;
  logic [NUM_VCS-1:0] pending;
  logic [NUM_VCS-1:0] behind_one;
  logic [NUM_VCS-1:0] behind_two;
  logic [NUM_VCS-1:0] candidates;
  logic [NUM_VCS-1:0] candidate_grant;
  logic [VC_W-1:0] candidate_vc;
  logic from_link;
  logic select_next;
  header_t select_hdr;
  logic [FLOW_W-1:0] select_flow;

  // selected head, decided in the next cycle
  logic select_valid_q;
  logic select_link_q;
  logic [VC_W-1:0] select_vc_q;
  // verilator lint_off UNUSEDSIGNAL
  // the destination, mode and route of a landed head are not needed past the router
  header_t hdr_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [PAGE_W-1:0] pages_q;
  logic select_last_q;
  logic [FLOW_W-1:0] flow;
  logic select_load;

  // promotion stage
  logic promote_valid_q;
  logic promote_flush_q;
  logic promote_fenced_q;
  logic [INDEX_W-1:0] promote_desc_q;
  logic [FLOW_W-1:0] promote_flow_q;
  logic [SEQ_W-1:0] promote_seq_q;

  // decision
  logic promote_hold;
  logic promote_active;
  logic take;
  logic [INDEX_W-1:0] free_desc;
  logic free_any;
  logic [SEQ_W-1:0] expected;
  logic [SEQ_W-1:0] distance;
  logic from_ram;
  logic void_head;
  logic epoch_read_q;
  logic reset_last_q;
  logic [FLOW_W-1:0] reset_last_flow_q;
  logic flow_epoch;
  logic stale;
  logic [DESCS-1:0] same_number;
  logic duplicate;
  logic numbered;
  logic in_sequence;
  logic ahead;
  logic behind;
  logic discard;
  logic store;
  logic append;
  logic bypass;
  logic reset_here;
  logic lost;

  // expected number tables, one bank written by the decisions and one by the promotions
  expected_write_t [1:0] write_q;
  expected_write_t [1:0] write_prev_q;
  expected_write_t [1:0] write_next;
  logic [1:0][SEQ_W-1:0] bank_read;
  logic [1:0] bank_checked;
  logic [1:0] bank_corrected;
  logic [1:0] bank_double;
  logic [1:0] bank_lost;
  logic [FLOW_W-1:0] read_flow;

  // acknowledgement queue head
  logic ack_pop;
  logic [INDEX_W-1:0] ack_head;
  logic ack_empty;

  assign discard = port.discard;

  // Waiting heads, at the front of an idle vc, or behind the tail of the packet being written
  // when that tail is first or second. Taking the head behind a second tail lets its decision
  // meet the pop of the tail, so the writer goes on without a gap and one vc of two-flit
  // packets fills every cycle. The vc of the head being decided offers the head behind it
  // when that head is a one-flit packet, at the front of an idle vc or second behind a tail
  // that leaves in this cycle. The writer then holds at most one packet behind the one it
  // writes.
  always_comb begin
    for (int v = 0; v < NUM_VCS; v++) begin
      logic tail_first;
      logic tail_second;
      tail_first = heads.front[v].ctrl.ftype[1] && heads.second_valid[v] &&
          heads.second[v].ctrl.ftype[0];
      tail_second = !heads.front[v].ctrl.ftype[1] && heads.second_valid[v] &&
          heads.second[v].ctrl.ftype[1] && heads.third_valid[v] && heads.third[v].ctrl.ftype[0];
      head[v] = admit.vc_idle[v] ? heads.front[v] : tail_first ? heads.second[v] :
          heads.third[v];
      pending[v] = heads.front_valid[v] && (admit.vc_idle[v] ? heads.front[v].ctrl.ftype[0] :
          (admit.vc_lookahead[v] && (tail_first || tail_second)));
      behind_one[v] = admit.vc_idle[v] && heads.front_valid[v] &&
          (heads.front[v].ctrl.ftype == FLIT_HEAD_TAIL) && heads.second_valid[v] &&
          heads.second[v].ctrl.ftype[0];
      behind_two[v] = admit.vc_leaving[v] && (heads.second[v].ctrl.ftype == FLIT_HEAD_TAIL) &&
          heads.third_valid[v] && heads.third[v].ctrl.ftype[0];
    end
    candidates = pending;
    if (select_valid_q) begin
      candidates[select_vc_q] = admit.vc_idle[select_vc_q] ? behind_one[select_vc_q] :
          behind_two[select_vc_q];
      head[select_vc_q] = admit.vc_idle[select_vc_q] ? heads.second[select_vc_q] :
          heads.third[select_vc_q];
    end
  end

  phk_rr_arb #(
      .N(NUM_VCS)
  ) u_select_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (candidates),
      .update(select_load),
      .grant (candidate_grant)
  );

  always_comb begin
    candidate_vc = '0;
    for (int v = NUM_VCS - 1; v >= 0; v--) begin
      if (candidate_grant[v]) candidate_vc = VC_W'(v);
    end
  end

  // A head on the link into an empty vc is selected in its arrival cycle when no landed head
  // waits, and its beat is kept by the output stage for the bypass.
  assign from_link = (candidates == '0) && heads.arrival_head;
  assign select_next = (candidates != '0) || heads.arrival_head;
  assign select_hdr = from_link ? heads.arrival.hdr : head[candidate_vc].hdr;
  assign select_flow = {select_hdr.src[SOURCE_W-1:0], select_hdr.cls};
  assign select_load = !select_valid_q || take;
  assign port.bypass_capture = select_load && from_link;
  assign read_flow = select_load ? select_flow : flow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid_q <= 1'b0;
    end else if (select_load) begin
      select_valid_q <= select_next;
    end
  end

  always_ff @(posedge clk) begin
    if (select_load) begin
      select_link_q <= from_link;
      select_vc_q <= from_link ? heads.arrival_vc : candidate_vc;
      hdr_q <= select_hdr;
      pages_q <= from_link ? heads.arrival.pages : head[candidate_vc].pages;
      select_last_q <= from_link ? heads.arrival.ctrl.ftype[1] : 1'b0;
    end
  end

  assign flow = {hdr_q.src[SOURCE_W-1:0], hdr_q.cls};

  // Expected numbers. A word is in the bank named by its flow's bank flag, or in a write not yet
  // seen by the read, the newer first. The read was made in the cycle before, so the writes of
  // the last two cycles are forwarded.
  always_comb begin
    logic hit;
    hit = 1'b0;
    expected = '0;
    for (int age = 0; age < 2; age++) begin
      for (int b = 0; b < 2; b++) begin
        expected_write_t w;
        w = (age == 0) ? write_q[b] : write_prev_q[b];
        if (!hit && w.valid && (w.flow == flow)) begin
          hit = 1'b1;
          expected = w.seq;
        end
      end
    end
    from_ram = !hit && known_q[flow];
    if (from_ram) expected = bank_read[bank_q[flow]];
  end

  // Epoch of the flow, read with the expected number. A reset in the read cycle toggles the
  // flop only after the read, so it is applied here. A reset in the decision cycle is not, and
  // the head is judged by the epoch and numbering from before the reset.
  always_ff @(posedge clk) begin
    epoch_read_q <= epoch_q[read_flow];
    reset_last_flow_q <= flow_reset_flow;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_last_q <= 1'b0;
    end else begin
      reset_last_q <= flow_reset_valid;
    end
  end

  assign flow_epoch = epoch_read_q ^ (reset_last_q && (reset_last_flow_q == flow));

  // Only one packet per number of a flow is ever appended, so a head that meets a waiting,
  // due or promoted packet of its flow with its number is retired as behind.
  always_comb begin
    for (int d = 0; d < DESCS; d++) begin
      same_number[d] = (waiting_q[d] || due_q[d]) && (flow_q[d] == flow) &&
          (seq_q[d] == hdr_q.seq);
    end
  end

  assign duplicate = (same_number != '0) || (promote_valid_q && !promote_flush_q &&
                                             (promote_flow_q == flow) &&
                                             (promote_seq_q == hdr_q.seq));

  // fenced first, then a stale epoch, then the number
  assign lost = from_ram && bank_lost[bank_q[flow]];
  assign distance = hdr_q.seq - expected;
  assign void_head = fenced_q[flow] || lost;
  assign stale = !void_head && (hdr_q.epoch != flow_epoch);
  assign numbered = !void_head && !stale && !duplicate;
  assign in_sequence = numbered && (distance == '0);
  assign ahead = numbered && (distance != '0) && (distance <= SEQ_W'(1 << (SEQ_W - 1)));
  assign behind = !void_head && !in_sequence && !ahead;
  assign reset_here = flow_reset_valid && (flow_reset_flow == flow);

  // A head is never refused for want of a descriptor, because every taken packet holds space
  // of its source, and the checker asserts that one is free.
  assign take = select_valid_q && free_any;

  always_comb begin
    free_desc = '0;
    for (int d = DESCS - 1; d >= 0; d--) begin
      if (free_q[d]) free_desc = INDEX_W'(d);
    end
  end

  assign free_any = (free_q != '0);

  assign store = ahead || (in_sequence && !discard);
  assign append = take && in_sequence && !discard;
  assign bypass = append && select_link_q && port.idle;
  assign retired = take && !store;
  assign retired_fenced = take && fenced_q[flow];
  assign protocol_error = take && behind;
  assign fence_start = take && lost && !fenced_q[flow];
  assign detail = {8'(hdr_q.src), 4'(hdr_q.cls), hdr_q.seq[3:0]};

  assign admit.valid = take;
  assign admit.vc = select_vc_q;
  assign admit.desc = DESC_W'(free_desc);
  assign admit.store = store;
  assign init.valid = take && store;
  assign init.desc = DESC_W'(free_desc);
  assign init.pages = pages_q;
  assign init.src = hdr_q.src;
  assign init.cls = hdr_q.cls;
  assign port.bypass_valid = bypass;

  // errors count only for a word taken from its bank in a decision
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_checked[b] = take && from_ram && (bank_q[flow] == 1'(b));
    end
  end

  assign expected_corrected = bank_checked & bank_corrected;
  assign expected_double = bank_checked & bank_double;

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    phk_ram_ecc #(
        .WIDTH        (SEQ_W),
        .DEPTH        (FLOWS),
        .FLOP_MAX_BITS(0)
    ) u_expected (
        .clk         (clk),
        .rst_n       (rst_n),
        .wr_en       (write_q[b].valid),
        .wr_addr     (write_q[b].flow),
        .wr_data     (write_q[b].seq),
        .rd_en       (1'b1),
        .rd_addr     (read_flow),
        .rd_check    (bank_checked[b]),
        .rd_data     (bank_read[b]),
        .rd_corrected(bank_corrected[b]),
        .rd_double   (bank_double[b]),
        .rd_lost     (bank_lost[b])
    );
  end

  // Promotion. The waiting packet that becomes expected is found by matching its flow and
  // number against the number after every append or retirement of an expected packet, for the
  // decided head and for the promoted packet. A match of the promoted packet is promoted in the
  // next cycle, so a chain of one flow moves at one packet per cycle, and other matches are
  // marked due and taken in turn.
  logic promote_append;
  logic promote_reset;
  logic [SEQ_W-1:0] head_after;
  logic [SEQ_W-1:0] promote_after;
  logic [DESCS-1:0] head_match;
  logic [DESCS-1:0] chain_match;
  logic [DESCS-1:0] chain_first;
  logic [DESCS-1:0] reset_match;
  logic [DESCS-1:0] fence_match;
  logic [DESCS-1:0] turn_request;
  logic [DESCS-1:0] turn_grant;
  logic chain;
  logic [INDEX_W-1:0] chain_desc;
  logic [INDEX_W-1:0] turn_desc;
  logic [INDEX_W-1:0] next_desc;
  logic next_valid;
  logic next_flush;
  logic next_fenced;
  logic [SEQ_W-1:0] next_seq;

  // A promotion waits while a head of its flow is decided, so a head never meets a number
  // that moves in its own cycle. Such a head waits too, and the promotion finds it next cycle.
  assign promote_hold = promote_valid_q && select_valid_q && (promote_flow_q == flow);
  assign promote_active = promote_valid_q && !promote_hold;
  assign promote_reset = flow_reset_valid && (flow_reset_flow == promote_flow_q);
  assign promote_append = promote_active && !promote_flush_q && !promote_reset;
  assign head_after = hdr_q.seq + 1'b1;
  assign promote_after = promote_seq_q + 1'b1;

  always_comb begin
    for (int d = 0; d < DESCS; d++) begin
      head_match[d] = waiting_q[d] && (flow_q[d] == flow) && (seq_q[d] == head_after);
      chain_match[d] = waiting_q[d] && (flow_q[d] == promote_flow_q) &&
          (seq_q[d] == promote_after);
      reset_match[d] = (waiting_q[d] || due_q[d]) && (flow_q[d] == flow_reset_flow);
      fence_match[d] = (waiting_q[d] || due_q[d]) && (flow_q[d] == flow);
    end
  end

  assign chain = promote_append && (chain_match != '0);
  assign chain_first = chain_match & ~(chain_match - 1'b1);

  always_comb begin
    chain_desc = '0;
    turn_desc  = '0;
    for (int d = 0; d < DESCS; d++) begin
      if (chain_first[d]) chain_desc = chain_desc | INDEX_W'(d);
      if (turn_grant[d]) turn_desc = turn_desc | INDEX_W'(d);
    end
  end

  assign turn_request = due_q | flush_q;

  phk_rr_arb #(
      .N(DESCS)
  ) u_turn_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (turn_request),
      .update(!chain && !promote_hold),
      .grant (turn_grant)
  );

  // A packet picked in the cycle of a flow reset or a fence start of its flow is retired.
  assign next_valid = chain || (turn_request != '0);
  assign next_desc = chain ? chain_desc : turn_desc;
  assign next_seq = chain ? promote_after : seq_q[next_desc];
  assign next_fenced = (!chain && flush_fenced_q[next_desc]) ||
      (fence_start && (flow_q[next_desc] == flow));
  assign next_flush = (!chain && flush_q[next_desc]) || next_fenced ||
      (flow_reset_valid && (flow_q[next_desc] == flow_reset_flow));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promote_valid_q <= 1'b0;
    end else if (!promote_hold) begin
      promote_valid_q <= next_valid;
    end
  end

  // a held promotion keeps a flow reset or fence start of its flow for when it goes
  always_ff @(posedge clk) begin
    if (!promote_hold) begin
      promote_desc_q <= next_desc;
      promote_flow_q <= flow_q[next_desc];
      promote_seq_q <= next_seq;
      promote_flush_q <= next_flush;
      promote_fenced_q <= next_fenced;
    end else begin
      if (promote_reset) promote_flush_q <= 1'b1;
      if (fence_start) begin
        promote_flush_q  <= 1'b1;
        promote_fenced_q <= 1'b1;
      end
    end
  end

  // expected number writes, registered to keep the encoder off the decision
  always_comb begin
    write_next[0] = '{valid: take && in_sequence && !reset_here, flow: flow, seq: head_after};
    write_next[1] = '{valid: promote_append, flow: promote_flow_q, seq: promote_after};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      write_prev_q <= '0;
    end else begin
      write_q <= write_next;
      write_prev_q <= write_q;
      // a flow reset hides the words of its flow that the table has not taken yet
      for (int b = 0; b < 2; b++) begin
        if (flow_reset_valid && (write_q[b].flow == flow_reset_flow)) begin
          write_prev_q[b].valid <= 1'b0;
        end
      end
    end
  end

  // tables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= '0;
      bank_q <= '0;
      fenced_q <= '0;
      epoch_q <= '0;
      free_q <= '1;
      waiting_q <= '0;
      due_q <= '0;
      flush_q <= '0;
      flush_fenced_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (write_next[b].valid) begin
          known_q[write_next[b].flow] <= 1'b1;
          bank_q[write_next[b].flow] <= 1'(b);
        end
      end
      if (fence_start) fenced_q[flow] <= 1'b1;

      // a flow reset restarts the flow at expected number 0, lifts its fence and starts an epoch
      if (flow_reset_valid) begin
        known_q[flow_reset_flow]  <= 1'b0;
        fenced_q[flow_reset_flow] <= 1'b0;
        epoch_q[flow_reset_flow]  <= !epoch_q[flow_reset_flow];
      end

      // waiting packets become due, and are retired by a fence or a flow reset
      for (int d = 0; d < DESCS; d++) begin
        logic due_set;
        logic flush_set;
        logic fence_set;
        due_set = (take && in_sequence && head_match[d]) || (promote_append && chain_match[d] &&
                                                             !chain_first[d]);
        fence_set = fence_start && fence_match[d];
        flush_set = fence_set || (flow_reset_valid && reset_match[d]);
        if (due_set) begin
          waiting_q[d] <= 1'b0;
          due_q[d] <= 1'b1;
        end
        if (flush_set) begin
          waiting_q[d] <= 1'b0;
          due_q[d] <= 1'b0;
          flush_q[d] <= 1'b1;
          if (fence_set) flush_fenced_q[d] <= 1'b1;
        end
      end
      if (next_valid && !promote_hold) begin
        waiting_q[next_desc] <= 1'b0;
        due_q[next_desc] <= 1'b0;
        flush_q[next_desc] <= 1'b0;
        flush_fenced_q[next_desc] <= 1'b0;
      end

      // A head that would wait in the cycle of the reset of its flow is retired with the
      // packets already waiting.
      if (take) begin
        free_q[free_desc] <= 1'b0;
        if (ahead) begin
          if (reset_here) flush_q[free_desc] <= 1'b1;
          else waiting_q[free_desc] <= 1'b1;
        end
      end
      if (ack_pop) free_q[ack_head] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      flow_q[free_desc] <= flow;
      len_q[free_desc]  <= hdr_q.len;
      seq_q[free_desc]  <= hdr_q.seq;
    end
  end

  // appends leave from a push register, the decided head first
  logic [1:0] append_q;
  logic [1:0][CLASS_W-1:0] append_cls_q;
  ready_entry_t [1:0] entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_q <= '0;
    end else begin
      append_q <= {promote_active, append};
    end
  end

  always_ff @(posedge clk) begin
    append_cls_q[0] <= hdr_q.cls;
    append_cls_q[1] <= CLASS_W'(promote_flow_q);
    entry_q[0] <= '{
        bypass: bypass,
        whole: bypass && select_last_q,
        drop: 1'b0,
        fenced: 1'b0,
        len: hdr_q.len,
        desc: DESC_W'(free_desc)
    };
    entry_q[1] <= '{
        bypass: 1'b0,
        whole: 1'b0,
        drop: !promote_append || discard,
        fenced: promote_fenced_q,
        len: len_q[promote_desc_q],
        desc: DESC_W'(promote_desc_q)
    };
  end

  assign ready.append = append_q;
  assign ready.append_cls = append_cls_q;
  assign ready.entry = entry_q;

  // Acknowledgements. Every packet keeps its descriptor until its acknowledgement is sent, so
  // the queue of descriptors never overflows and the message is built from the flow and
  // length kept per descriptor. A packet retired at its decision and a packet finished by the
  // reader can join in one cycle.
  logic [1:0] ack_push_q;
  logic [1:0][INDEX_W-1:0] ack_push_desc_q;
  // verilator lint_off UNUSEDSIGNAL
  // the queue is never read ahead, and its count is for the checker
  logic ack_next_valid;
  logic [INDEX_W-1:0] ack_next;
  logic [COUNT_W-1:0] ack_count;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_push_q <= '0;
    end else begin
      ack_push_q <= {retire.valid, retired};
    end
  end

  always_ff @(posedge clk) begin
    ack_push_desc_q <= {INDEX_W'(retire.desc), free_desc};
  end

  phk_egress_queue #(
      .WIDTH (INDEX_W),
      .DEPTH (DESCS),
      .PUSHES(2)
  ) u_acks (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ack_push_q),
      .push_data (ack_push_desc_q),
      .pop       (ack_pop),
      .pop_data  (ack_head),
      .next_valid(ack_next_valid),
      .next_data (ack_next),
      .empty     (ack_empty),
      .count     (ack_count)
  );

  // Message port, one message per cycle from a register. An acknowledgement and a grant that
  // meet take turns, so neither waits for more than one message of the other.
  logic message_valid_q;
  space_msg_t message_q;
  logic message_load;
  logic send_grant;
  logic grant_turn_q;
  space_msg_t ack_msg;
  logic [SOURCE_W-1:0] ack_source;
  logic ack_wanted;
  logic wanted_sent_q;
  logic [SOURCE_W-1:0] wanted_source_q;

  // the chosen source keeps its pages, so its acknowledgements never carry wanted
  assign ack_source = SOURCE_W'(flow_q[ack_head] >> CLASS_W);
  assign ack_wanted = wanted && (ack_source != chosen_source);

  always_comb begin
    ack_msg = '0;
    ack_msg.dest = NODE_W'(ack_source);
    ack_msg.origin = node_id;
    ack_msg.kind = SPACE_ACK;
    ack_msg.cls = CLASS_W'(flow_q[ack_head]);
    ack_msg.pages = cost_pages(len_q[ack_head]);
    ack_msg.wanted = ack_wanted;
  end

  assign message_load = !message_valid_q || space_out.ready;
  assign send_grant = grant_valid && (ack_empty || grant_turn_q);
  assign grant_taken = message_load && send_grant;
  assign ack_pop = message_load && !send_grant && !ack_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      message_valid_q <= 1'b0;
      grant_turn_q <= 1'b0;
    end else begin
      if (message_load) message_valid_q <= send_grant || !ack_empty;
      if (message_load && grant_valid && !ack_empty) grant_turn_q <= !send_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (message_load) message_q <= send_grant ? grant_msg : ack_msg;
  end

  assign space_out.valid = message_valid_q;
  assign space_out.msg = message_q;

  // wanted acknowledgement taken, for the recall flags of the grant unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wanted_sent_q <= 1'b0;
    end else begin
      wanted_sent_q <= ack_pop && ack_wanted;
    end
  end

  always_ff @(posedge clk) begin
    wanted_source_q <= ack_source;
  end

  assign wanted_sent = wanted_sent_q;
  assign wanted_source = wanted_source_q;

endmodule
