module phk_egress_checker
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter int unsigned NODES = 16,
    localparam int unsigned SOURCE_W = $clog2(NODES),
    localparam int unsigned FLOWS = NODES * NUM_CLASSES,
    localparam int unsigned FLOW_W = $clog2(FLOWS),
    localparam int unsigned DESCS = DESCRIPTORS,
    localparam int unsigned COUNT_W = $clog2(DESCS + 1)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic         [       NODE_W-1:0]            node_id,
    input logic                                        link_valid,
    input logic         [         VC_W-1:0]            link_vc,
    input logic                                        credit_valid,
    input logic                                        pop_valid,
    input logic         [         VC_W-1:0]            pop_vc,
    input logic                                        tvalid,
    input logic                                        tready,
    input logic         [       DATA_W-1:0]            tdata,
    input logic         [       KEEP_W-1:0]            tkeep,
    input logic                                        tlast,
    input logic         [    M_TUSER_W-1:0]            tuser,
    input logic                                        space_valid,
    input logic                                        space_ready,
    input space_msg_t                                  space_msg,
    input logic                                        select_valid,
    input logic                                        free_any,
    input logic                                        take,
    input logic         [       DESC_W-1:0]            take_desc,
    input logic         [       FLOW_W-1:0]            take_flow,
    input logic         [        SEQ_W-1:0]            take_seq,
    input logic         [        LEN_W-1:0]            take_len,
    input logic         [        SEQ_W-1:0]            take_expected,
    input logic                                        take_fenced,
    input logic                                        take_lost,
    input logic                                        take_in_sequence,
    input logic                                        take_ahead,
    input logic                                        take_store,
    input logic                                        take_epoch,
    input logic                                        take_stale,
    input logic                                        promote_valid,
    input logic                                        promote_append,
    input logic         [       DESC_W-1:0]            promote_desc,
    input logic         [       FLOW_W-1:0]            promote_flow,
    input logic         [        SEQ_W-1:0]            promote_seq,
    input logic         [        DESCS-1:0]            waiting,
    input logic         [        DESCS-1:0]            due,
    input logic         [       FLOW_W-1:0]            desc_flow    [DESCS],
    input logic         [        SEQ_W-1:0]            desc_seq     [DESCS],
    input logic         [        LEN_W-1:0]            desc_len     [DESCS],
    input logic                                        ack_pop,
    input logic         [       DESC_W-1:0]            ack_desc,
    input logic         [              1:0]            ack_push,
    input logic         [              1:0][DESC_W-1:0] ack_push_desc,
    input logic         [      COUNT_W-1:0]            ack_count,
    input logic                                        grant_taken,
    input logic                                        wanted,
    input logic         [     SOURCE_W-1:0]            chosen_source,
    input logic                                        wanted_sent,
    input logic         [     SOURCE_W-1:0]            wanted_source,
    input logic                                        protocol_error,
    input flow_reset_t                                 flow_reset,
    input logic                                        init_valid,
    input logic         [       DESC_W-1:0]            init_desc,
    input logic         [       PAGE_W-1:0]            init_pages,
    input logic         [       NODE_W-1:0]            init_src,
    input logic         [      CLASS_W-1:0]            init_cls,
    input logic                                        lookup_used,
    input logic         [       DESC_W-1:0]            lookup_desc,
    input logic         [       PAGE_W-1:0]            lookup_pages,
    input logic         [       NODE_W-1:0]            lookup_src,
    input logic         [      CLASS_W-1:0]            lookup_cls,
    input logic         [              1:0]            lookup_lost,
    input logic                                        record_double,
    input logic                                        finish,
    input logic         [       DESC_W-1:0]            reader_desc,
    input logic                                        alloc_valid,
    input logic         [       PAGE_W-1:0]            alloc_page,
    input logic         [       DESC_W-1:0]            alloc_desc,
    input logic         [ PAGE_COUNT_W-1:0]            free_count,
    input logic                                        release_valid,
    input logic         [       PAGE_W-1:0]            release_first,
    input logic         [ PAGE_COUNT_W-1:0]            release_count,
    input logic                                        abandon_valid,
    input logic         [       DESC_W-1:0]            abandon_desc,
    input logic                                        walking,
    input logic                                        walk_end,
    input logic         [              1:0]            append,
    input logic         [              1:0][CLASS_W-1:0] append_cls,
    input ready_entry_t [              1:0]            append_entry,
    input logic                                        choice_update,
    input logic         [  NUM_CLASSES-1:0]            choice_pick,
    input logic                                        choice_profile,
    input logic         [  NUM_CLASSES-1:0]            choice_candidates,
    input logic                                        choice_valid,
    input logic         [      COUNT_W-1:0]            choice_count,
    input logic         [  NUM_CLASSES-1:0]            weight_set,
    input logic                                        discard,
    input logic         [      BURST_W+9:0]            bucket,
    input logic         [      BURST_W-1:0]            c0_burst,
    input logic         [      NUM_VCS-1:0]            page_start,
    input logic         [      NUM_VCS-1:0][LEN_W-1:0] index
);

  // page ownership, descriptor use and landing occupancy
  logic [DESC_W:0] owner_q[STORE_PAGES];
  logic [PAGE_COUNT_W-1:0] desc_pages_q[DESCS];
  logic [NUM_VCS-1:0][SLOT_W+1:0] occupancy_q;
  logic [PAGE_COUNT_W-1:0] abandoned_pages;
  logic double_alloc;
  logic foreign_release;
  logic chain_mismatch;
  logic page_flags_match;
  logic [PAGE_W+NODE_W+CLASS_W-1:0] static_q[DESCS];
  logic abandon_whole;

  // the first cycle of a walk stops the writer but returns one page, as every later cycle
  assign abandon_whole = abandon_valid && !walking;

  always_comb begin
    abandoned_pages = '0;
    for (int p = 0; p < STORE_PAGES; p++) begin
      if (owner_q[p] == {1'b1, abandon_desc}) abandoned_pages++;
    end
    double_alloc = alloc_valid && owner_q[alloc_page][DESC_W];
    foreign_release = release_valid && !abandon_whole &&
        (owner_q[release_first] != {1'b1, reader_desc});
    chain_mismatch = abandon_whole && (abandoned_pages != (release_valid ? release_count : '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < STORE_PAGES; p++) owner_q[p] <= '0;
      for (int d = 0; d < DESCS; d++) desc_pages_q[d] <= '0;
      occupancy_q <= '0;
    end else begin
      if (release_valid && !abandon_whole) begin
        owner_q[release_first] <= '0;
      end
      if (abandon_whole) begin
        for (int p = 0; p < STORE_PAGES; p++) begin
          if (owner_q[p] == {1'b1, abandon_desc}) owner_q[p] <= '0;
        end
      end
      if (alloc_valid) begin
        owner_q[alloc_page] <= {1'b1, alloc_desc};
      end
      for (int d = 0; d < DESCS; d++) begin
        if (abandon_whole && (abandon_desc == DESC_W'(d))) begin
          desc_pages_q[d] <= '0;
        end else begin
          desc_pages_q[d] <= desc_pages_q[d] +
              PAGE_COUNT_W'(alloc_valid && (alloc_desc == DESC_W'(d))) -
              PAGE_COUNT_W'(release_valid && (reader_desc == DESC_W'(d)));
        end
      end
      for (int v = 0; v < NUM_VCS; v++) begin
        occupancy_q[v] <= occupancy_q[v] + (SLOT_W + 2)'(link_valid && (link_vc == VC_W'(v))) -
            (SLOT_W + 2)'(pop_valid && (pop_vc == VC_W'(v)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init_valid) static_q[init_desc] <= {init_pages, init_src, init_cls};
  end

  // Descriptor life: taken at a head decision, acknowledged once, freed when the
  // acknowledgement is sent. The reader takes only packets that are taken and not yet
  // acknowledged.
  logic [DESCS-1:0] in_use_q;
  logic [DESCS-1:0] acked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q <= '0;
      acked_q  <= '0;
    end else begin
      if (take) begin
        in_use_q[take_desc] <= 1'b1;
        acked_q[take_desc]  <= 1'b0;
      end
      for (int i = 0; i < 2; i++) begin
        if (ack_push[i]) acked_q[ack_push_desc[i]] <= 1'b1;
      end
      if (ack_pop) in_use_q[ack_desc] <= 1'b0;
    end
  end

  descriptor_taken_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !in_use_q[take_desc]);

  one_ack_per_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!ack_push[0] || (in_use_q[ack_push_desc[0]] && !acked_q[ack_push_desc[0]])) &&
      (!ack_push[1] || (in_use_q[ack_push_desc[1]] && !acked_q[ack_push_desc[1]])) &&
      !(ack_push == 2'b11 && ack_push_desc[0] == ack_push_desc[1]));

  ack_sent_once_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_pop |-> in_use_q[ack_desc] && acked_q[ack_desc]);

  ack_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ack_count <= COUNT_W'(DESCS));

  reader_takes_live_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used |-> in_use_q[lookup_desc] && !acked_q[lookup_desc]);

  reader_finishes_live_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish |-> in_use_q[reader_desc] && !acked_q[reader_desc]);

  // every head is taken at its decision, so a descriptor is always free for it
  no_head_refused :
  assert property (@(posedge clk) disable iff (!rst_n) select_valid |-> free_any);

  // acknowledgement content, from the packet's own header
  logic [FLOW_W-1:0] sent_flow;

  assign sent_flow = {space_msg.dest[SOURCE_W-1:0], space_msg.cls};

  logic [FLOW_W-1:0] popped_flow_q;
  logic [LEN_W-1:0] popped_len_q;

  always_ff @(posedge clk) begin
    popped_flow_q <= desc_flow[ack_desc];
    popped_len_q  <= desc_len[ack_desc];
  end

  ack_message_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_pop |=> space_valid && space_msg.kind == SPACE_ACK && space_msg.origin == node_id &&
      space_msg.pages == cost_pages(popped_len_q) && sent_flow == popped_flow_q);

  // the wanted flag of the cycle an acknowledgement is taken, never to the chosen source
  logic popped_wanted_q;

  always_ff @(posedge clk) begin
    popped_wanted_q <= wanted && (SOURCE_W'(desc_flow[ack_desc] >> CLASS_W) != chosen_source);
  end

  ack_wanted_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_pop |=> space_msg.wanted == popped_wanted_q);

  wanted_ack_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      wanted_sent == ($past(ack_pop) && space_msg.wanted) &&
      (!wanted_sent || 32'(wanted_source) == 32'(space_msg.dest)));

  grant_message_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_taken |=> space_valid && space_msg.kind inside {SPACE_GRANT, SPACE_RECALL});

  // the reader takes the fields written for its descriptor, read ahead or forwarded
  reader_takes_written_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used |->
      (lookup_lost[0] || ({lookup_pages, lookup_src, lookup_cls} == static_q[lookup_desc])));

  // A record word with a double error beside a lost table word has no outcome of its own,
  // so a test that reaches it stops here.
  lost_record_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used |-> !(lookup_lost[1] && record_double));

  // a progress word is read only once its first page is held
  lost_progress_holds_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used && lookup_lost[1] |-> desc_pages_q[lookup_desc] != '0);

  // a walk ends on the last page its descriptor holds
  walk_returns_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_end |-> desc_pages_q[reader_desc] == PAGE_COUNT_W'(1));

  // store accounting
  page_never_double_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) !double_alloc);

  alloc_from_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_count != '0);

  free_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_count <= PAGE_COUNT_W'(STORE_PAGES));

  page_released_by_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !foreign_release);

  abandoned_chain_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !chain_mismatch);

  // Ordering, unless a bench puts wrong numbers on purpose (+source_faults).
  bit source_faults;

  initial source_faults = $test$plusargs("source_faults");

  // A FLOW_RESET without a FLOW_FENCE of the same flow since its last reset leaves that flow
  // unspecified, because packets sent before it can still land with the old numbers. The
  // ordering checks stand down for that flow from the cycle after the reset. The flow counts as
  // drained again only at its next reset that follows a FLOW_FENCE of it, because only that
  // procedure waits for every packet sent before to be acknowledged, so the checks resume
  // there and at rst_n.
  logic [FLOWS-1:0] fence_written_q;
  logic [FLOWS-1:0] unfenced_q;
  logic reset_named;
  logic [FLOW_W-1:0] reset_flow;

  assign reset_named = (flow_reset.dest == node_id) && (32'(flow_reset.src) < NODES);
  assign reset_flow  = {flow_reset.src[SOURCE_W-1:0], flow_reset.cls};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_written_q <= '0;
      unfenced_q <= '0;
    end else if (reset_named) begin
      if (flow_reset.fence) fence_written_q[reset_flow] <= 1'b1;
      if (flow_reset.valid) begin
        fence_written_q[reset_flow] <= 1'b0;
        unfenced_q[reset_flow] <= !fence_written_q[reset_flow];
      end
    end
  end

  // Expected numbers kept here from the appends and retirements alone. The table read with
  // its forwarding must give the same number at every decision, every head in sequence and
  // every promoted packet must carry it, and the appends of a flow follow its numbers.
  logic [SEQ_W-1:0] expected_q[FLOWS];
  logic stand_down;
  logic promote_stand_down;

  assign stand_down = source_faults || unfenced_q[take_flow];
  assign promote_stand_down = source_faults || unfenced_q[promote_flow];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int f = 0; f < FLOWS; f++) expected_q[f] <= '0;
    end else begin
      if (take && take_in_sequence) expected_q[take_flow] <= take_seq + 1'b1;
      if (promote_append) expected_q[promote_flow] <= promote_seq + 1'b1;
      if (reset_named && flow_reset.valid) expected_q[reset_flow] <= '0;
    end
  end

  expected_number_read :
  assert property (@(posedge clk) disable iff (!rst_n || source_faults)
      take && !take_fenced && !take_lost |-> take_expected == expected_q[take_flow]);

  head_behind_only_unfenced :
  assert property (@(posedge clk) disable iff (!rst_n || source_faults)
      !protocol_error || unfenced_q[take_flow]);

  append_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && take_in_sequence && !stand_down |-> take_seq == expected_q[take_flow]);

  promote_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      promote_append && !promote_stand_down |-> promote_seq == expected_q[promote_flow]);

  promote_takes_its_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      promote_valid |-> in_use_q[promote_desc] && !acked_q[promote_desc] &&
      desc_flow[promote_desc] == promote_flow &&
      (!promote_append || desc_seq[promote_desc] == promote_seq));

  // A promotion moves the expected number on by one, whatever left the flow unspecified,
  // so it never moves back.
  promote_moves_forward :
  assert property (@(posedge clk) disable iff (!rst_n || source_faults)
      promote_append |-> promote_seq == expected_q[promote_flow]);

  // flow epochs at this destination, and the epoch of every taken head
  logic [FLOWS-1:0] epoch_q;
  logic desc_epoch_q[DESCS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (reset_named && flow_reset.valid) begin
      epoch_q[reset_flow] <= !epoch_q[reset_flow];
    end
  end

  always_ff @(posedge clk) begin
    if (take) desc_epoch_q[take_desc] <= take_epoch;
  end

  stale_by_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !take_fenced && !take_lost |-> take_stale == (take_epoch != epoch_q[take_flow]));

  stale_retired_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && take_stale |-> !take_store && protocol_error);

  append_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && take_in_sequence |-> take_epoch == epoch_q[take_flow]);

  promote_in_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      promote_append |-> desc_epoch_q[promote_desc] == epoch_q[promote_flow]);

  // only one packet per number of a flow waits or is appended
  function automatic bit number_held(logic [FLOW_W-1:0] flow, logic [SEQ_W-1:0] seq);
    for (int d = 0; d < DESCS; d++) begin
      if ((waiting[d] || due[d]) && desc_flow[d] == flow && desc_seq[d] == seq) return 1'b1;
    end
    return 1'b0;
  endfunction

  number_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && (take_ahead || take_in_sequence) |-> !number_held(take_flow, take_seq));

  // a waiting packet is promoted within 128 cycles of becoming expected
  logic [7:0] overdue_q[DESCS];

  always_ff @(posedge clk) begin
    for (int d = 0; d < DESCS; d++) begin
      if (!rst_n || !(waiting[d] || due[d]) || unfenced_q[desc_flow[d]] ||
          (desc_seq[d] != expected_q[desc_flow[d]])) begin
        overdue_q[d] <= '0;
      end else if (overdue_q[d] != '1) begin
        overdue_q[d] <= overdue_q[d] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int d = 0; d < DESCS; d++) begin
      waiting_promoted :
      assert (!rst_n || source_faults || overdue_q[d] <= 8'd130)
      else $error("phk_egress: waiting descriptor %0d not promoted in time", d);
    end
  end

  // a head waits only while it is ahead of its flow, and is stored
  wait_only_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && take_ahead |-> take_store && !take_in_sequence);

  // a flow reset leaves no packet of its flow waiting
  flush_on_flow_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_named && flow_reset.valid |=> flow_flushed($past(reset_flow)));

  function automatic bit flow_flushed(logic [FLOW_W-1:0] flow);
    for (int d = 0; d < DESCS; d++) begin
      if ((waiting[d] || due[d]) && desc_flow[d] == flow) return 1'b0;
    end
    return 1'b1;
  endfunction

  source_in_mesh :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> 32'(take_flow >> CLASS_W) < NODES && take_len != '0);

  // writer page start flags
  always_comb begin
    page_flags_match = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (page_start[v] != (index[v][OFFSET_W-1:0] == '0)) page_flags_match = 1'b0;
    end
  end

  writer_page_start_flags :
  assert property (@(posedge clk) disable iff (!rst_n) page_flags_match);

  // buffers
  landing_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy_q[link_vc] < (SLOT_W + 2)'(VC_DEPTH) || !link_valid);

  // handshakes
  axis_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tuser}
  ));

  space_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      space_valid && !space_ready |=> space_valid && $stable(
      space_msg
  ));

  // Class queues. Each append is numbered within its class, and the reader must take every
  // appended descriptor once, in the order of its class. The reader can take the first
  // append of a cycle in that same cycle.
  logic [DESCS-1:0] queued_q;
  logic [CLASS_W-1:0] queued_cls_q[DESCS];
  logic [15:0] queued_order_q[DESCS];
  logic [15:0] appended_q[NUM_CLASSES];
  logic [15:0] taken_q[NUM_CLASSES];
  logic [DESC_W-1:0] first_desc;
  logic [CLASS_W-1:0] first_cls;
  logic take_queued;
  logic take_appended;
  logic [CLASS_W-1:0] take_cls;
  logic [15:0] take_order;
  logic double_append;

  assign first_desc = append[0] ? append_entry[0].desc : append_entry[1].desc;
  assign first_cls = append[0] ? append_cls[0] : append_cls[1];
  assign take_queued = queued_q[lookup_desc];
  assign take_appended = (append != '0) && (first_desc == lookup_desc);
  assign take_cls = take_queued ? queued_cls_q[lookup_desc] : first_cls;
  assign take_order = take_queued ? queued_order_q[lookup_desc] : appended_q[first_cls];
  assign double_append = ((append == 2'b11) && (append_entry[0].desc == append_entry[1].desc)) ||
      (append[0] && queued_q[append_entry[0].desc]) ||
      (append[1] && queued_q[append_entry[1].desc]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      appended_q <= '{default: '0};
      taken_q <= '{default: '0};
    end else begin
      logic [15:0] counted[NUM_CLASSES];
      counted = appended_q;
      if (lookup_used) begin
        taken_q[take_cls] <= taken_q[take_cls] + 1'b1;
        queued_q[lookup_desc] <= 1'b0;
      end
      for (int i = 0; i < 2; i++) begin
        if (append[i]) begin
          if (!(lookup_used && !take_queued && take_appended &&
                (append_entry[i].desc == lookup_desc))) begin
            queued_q[append_entry[i].desc] <= 1'b1;
            queued_cls_q[append_entry[i].desc] <= append_cls[i];
            queued_order_q[append_entry[i].desc] <= counted[append_cls[i]];
          end
          counted[append_cls[i]] = counted[append_cls[i]] + 1'b1;
        end
      end
      appended_q <= counted;
    end
  end

  appended_once :
  assert property (@(posedge clk) disable iff (!rst_n) !double_append);

  taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used |-> take_queued || take_appended);

  class_append_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used |-> take_order == taken_q[take_cls]);

  // class tiers
  chosen_class_queued :
  assert property (@(posedge clk) disable iff (!rst_n) choice_valid |-> choice_count != '0);

  choice_among_candidates :
  assert property (@(posedge clk) disable iff (!rst_n)
      choice_update |-> (choice_pick & ~choice_candidates) == '0 && $onehot0(
      choice_pick
  ));

  // a class of weight 0 goes in the weighted tier only when no class of nonzero weight has a
  // packet
  weight_zero_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      choice_update && !discard && !choice_profile && ((choice_pick & ~weight_set) != '0)
      |-> (choice_candidates & weight_set) == '0);

  // The cap of the cycle before applies, because C0_BURST can be lowered at any time. After a
  // one-edge reset that cycle is the reset cycle, whose burst also filled the bucket.
  bucket_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      bucket
  ) <= $signed(
      {2'b00, $past(c0_burst), 8'd0}
  ));

  // a packet is charged to the bucket only while the bucket is above zero, so the debt stays
  // under one packet
  bucket_debt_below_packet :
  assert property (@(posedge clk) disable iff (!rst_n) $signed(
      bucket
  ) > -$signed(
      (BURST_W + 10)'(MAX_FLITS * 256)
  ));

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid && !credit_valid && !space_valid);

endmodule

bind phk_egress phk_egress_checker #(
    .NODES(NODES)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .node_id          (node_id),
    .link_valid       (from_router.valid),
    .link_vc          (from_router.vc),
    .credit_valid     (from_router.credit_valid),
    .pop_valid        (pop_valid),
    .pop_vc           (pop_vc),
    .tvalid           (m_axis.tvalid),
    .tready           (m_axis.tready),
    .tdata            (m_axis.tdata),
    .tkeep            (m_axis.tkeep),
    .tlast            (m_axis.tlast),
    .tuser            (m_axis.tuser),
    .space_valid      (space_out.valid),
    .space_ready      (space_out.ready),
    .space_msg        (space_out.msg),
    .select_valid     (u_decide.select_valid_q),
    .free_any         (u_decide.free_any),
    .take             (u_decide.take),
    .take_desc        (u_decide.free_desc),
    .take_flow        (u_decide.flow),
    .take_seq         (u_decide.hdr_q.seq),
    .take_len         (u_decide.hdr_q.len),
    .take_expected    (u_decide.expected),
    .take_fenced      (u_decide.fenced_q[u_decide.flow]),
    .take_lost        (u_decide.lost),
    .take_in_sequence (u_decide.in_sequence),
    .take_ahead       (u_decide.ahead),
    .take_store       (u_decide.store),
    .take_epoch       (u_decide.hdr_q.epoch),
    .take_stale       (u_decide.stale),
    .promote_valid    (u_decide.promote_valid_q),
    .promote_append   (u_decide.promote_append),
    .promote_desc     (u_decide.promote_desc_q),
    .promote_flow     (u_decide.promote_flow_q),
    .promote_seq      (u_decide.promote_seq_q),
    .waiting          (u_decide.waiting_q),
    .due              (u_decide.due_q),
    .desc_flow        (u_decide.flow_q),
    .desc_seq         (u_decide.seq_q),
    .desc_len         (u_decide.len_q),
    .ack_pop          (u_decide.ack_pop),
    .ack_desc         (u_decide.ack_head),
    .ack_push         (u_decide.ack_push_q),
    .ack_push_desc    (u_decide.ack_push_desc_q),
    .ack_count        (u_decide.ack_count),
    .grant_taken      (grant_taken),
    .wanted           (wanted),
    .chosen_source    (chosen_source),
    .wanted_sent      (wanted_sent),
    .wanted_source    (wanted_source),
    .protocol_error   (protocol_error),
    .flow_reset       (cfg.flow_reset),
    .init_valid       (init.valid),
    .init_desc        (init.desc),
    .init_pages       (init.pages),
    .init_src         (init.src),
    .init_cls         (init.cls),
    .lookup_used      (lookup.used),
    .lookup_desc      (lookup.desc),
    .lookup_pages     (lookup.pages),
    .lookup_src       (lookup.src),
    .lookup_cls       (lookup.cls),
    .lookup_lost      (desc_lost),
    .record_double    (u_desc.record_double),
    .finish           (u_reader.finish),
    .reader_desc      (u_reader.desc_q),
    .alloc_valid      (alloc_valid),
    .alloc_page       (free_page),
    .alloc_desc       (u_writer.write_desc),
    .free_count       (free_count),
    .release_valid    (release_valid),
    .release_first    (release_first),
    .release_count    (release_count),
    .abandon_valid    (abandon_valid),
    .abandon_desc     (abandon_desc),
    .walking          (u_reader.walking),
    .walk_end         (u_reader.walk_end),
    .append           (ready.append),
    .append_cls       (ready.append_cls),
    .append_entry     (ready.entry),
    .choice_update    (u_reader.u_classes.update),
    .choice_pick      (u_reader.u_classes.pick),
    .choice_profile   (u_reader.u_classes.pick_profile),
    .choice_candidates(u_reader.u_classes.candidates),
    .choice_valid     (u_reader.u_classes.choice_valid_q),
    .choice_count     (u_reader.u_classes.count_q[u_reader.u_classes.choice_cls_q]),
    .weight_set       (u_reader.u_classes.weight_set_q),
    .discard          (discard),
    .bucket           (u_reader.u_classes.bucket_q),
    .c0_burst         (cfg.c0_burst),
    .page_start       (u_writer.page_start_q),
    .index            (u_writer.index_q)
);
