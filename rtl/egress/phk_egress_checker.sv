module phk_egress_checker
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter int unsigned NODES = 16,
    parameter int unsigned DESCS = 80,
    localparam int unsigned SOURCE_W = $clog2(NODES),
    localparam int unsigned FLOWS = NODES * NUM_CLASSES,
    localparam int unsigned INORDER_PAGES = inorder_pages(NODES),
    localparam int unsigned RES_PAGES = res_pages(NODES),
    localparam int unsigned READY_COUNT_W = $clog2(READY_DEPTH + 1),
    localparam int unsigned ACK_COUNT_W = $clog2(ACK_DEPTH + 1)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic        [       NODE_W-1:0]            node_id,
    input logic                                       link_valid,
    input logic        [         VC_W-1:0]            link_vc,
    input logic                                       credit_valid,
    input logic                                       pop_valid,
    input logic        [         VC_W-1:0]            pop_vc,
    input logic                                       tvalid,
    input logic                                       tready,
    input logic        [       DATA_W-1:0]            tdata,
    input logic        [       KEEP_W-1:0]            tkeep,
    input logic                                       tlast,
    input logic        [    M_TUSER_W-1:0]            tuser,
    input logic                                       ack_valid,
    input logic                                       ack_ready,
    input ack_msg_t                                   ack_msg,
    input logic                                       decide_take,
    input logic                                       decide_front,
    input logic                                       decide_reserved,
    input logic        [      CLASS_W-1:0]            decide_cls,
    input logic                                       hold_valid,
    input logic        [      CLASS_W-1:0]            hold_cls,
    input logic        [  NUM_CLASSES-1:0]            class_request,
    input logic        [      BURST_W+9:0]            bucket,
    input logic        [      BURST_W-1:0]            c0_burst,
    input logic                                       decide_discard,
    input logic        [       NODE_W-1:0]            decide_src,
    input logic        [        NODES-1:0]            slot_valid,
    input logic                                       protocol_error,
    input logic        [$clog2(FLOWS)-1:0]            protocol_flow,
    input flow_reset_t                                flow_reset,
    input logic        [       PAGE_W-1:0]            region_used,
    input logic                                       init_valid,
    input logic        [       DESC_W-1:0]            init_desc,
    input logic        [       PAGE_W-1:0]            init_pages,
    input logic        [       NODE_W-1:0]            init_src,
    input logic        [      CLASS_W-1:0]            init_cls,
    input logic                                       lookup_used,
    input logic        [       DESC_W-1:0]            lookup_desc,
    input logic        [       PAGE_W-1:0]            lookup_pages,
    input logic        [       NODE_W-1:0]            lookup_src,
    input logic        [      CLASS_W-1:0]            lookup_cls,
    input logic        [              1:0]            lookup_lost,
    input logic        [       PAGE_W-1:0]            record_pages,
    input logic        [              1:0]            record_double,
    input logic                                       pool_release_valid,
    input logic        [       POOL_W-1:0]            pool_release_id,
    input logic                                       slot_release_valid,
    input logic        [       NODE_W-1:0]            slot_release_src,
    input logic                                       alloc_valid,
    input logic        [       PAGE_W-1:0]            alloc_page,
    input logic        [       DESC_W-1:0]            alloc_desc,
    input logic        [ PAGE_COUNT_W-1:0]            free_count,
    input logic                                       release_valid,
    input logic        [       PAGE_W-1:0]            release_first,
    input logic        [ PAGE_COUNT_W-1:0]            release_count,
    input logic                                       abandon_valid,
    input logic        [       DESC_W-1:0]            abandon_desc,
    input logic                                       walking,
    input logic                                       walk_end,
    input logic        [       DESC_W-1:0]            reader_desc,
    input logic        [READY_COUNT_W-1:0]            ready_count,
    input logic        [  ACK_COUNT_W-1:0]            ack_count,
    input logic        [      NUM_VCS-1:0]            page_start,
    input logic        [      NUM_VCS-1:0][LEN_W-1:0] index
);

  // page ownership, descriptor use and landing occupancy
  logic [DESC_W:0] owner_q[STORE_PAGES];
  logic [PAGE_COUNT_W-1:0] desc_pages_q[DESCS];
  logic [DESCS-1:0] in_use_q;
  logic [NUM_VCS-1:0][SLOT_W+1:0] occupancy_q;
  logic [PAGE_COUNT_W-1:0] abandoned_pages;
  logic [PAGE_COUNT_W-1:0] inorder_pages_held;
  logic double_alloc;
  logic foreign_release;
  logic chain_mismatch;
  logic reserved_over;
  logic page_flags_match;
  logic slot_released_q;
  logic [SOURCE_W-1:0] released_source_q;
  logic [PAGE_W+NODE_W+CLASS_W-1:0] static_q[DESCS];
  logic abandon_whole;

  // the first cycle of a walk stops the writer but returns one page, as every later cycle
  assign abandon_whole = abandon_valid && !walking;

  always_comb begin
    abandoned_pages = '0;
    inorder_pages_held = '0;
    reserved_over = 1'b0;
    for (int p = 0; p < STORE_PAGES; p++) begin
      if (owner_q[p] == {1'b1, abandon_desc}) abandoned_pages++;
    end
    for (int d = 0; d < DESCS; d++) begin
      if (d < INORDER_DESCRIPTORS) inorder_pages_held += desc_pages_q[d];
      else if (desc_pages_q[d] > PAGE_COUNT_W'(RES_PAGES)) reserved_over = 1'b1;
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
      in_use_q <= '0;
      occupancy_q <= '0;
      slot_released_q <= 1'b0;
      released_source_q <= '0;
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
      if (pool_release_valid) in_use_q[DESC_W'(pool_release_id)] <= 1'b0;
      if (slot_release_valid) begin
        in_use_q[DESC_W'(INORDER_DESCRIPTORS)+DESC_W'(slot_release_src)] <= 1'b0;
      end
      if (init_valid) in_use_q[init_desc] <= 1'b1;
      slot_released_q   <= slot_release_valid;
      released_source_q <= slot_release_src[SOURCE_W-1:0];
      for (int v = 0; v < NUM_VCS; v++) begin
        occupancy_q[v] <= occupancy_q[v] + (SLOT_W + 2)'(link_valid && (link_vc == VC_W'(v))) -
            (SLOT_W + 2)'(pop_valid && (pop_vc == VC_W'(v)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init_valid) static_q[init_desc] <= {init_pages, init_src, init_cls};
  end

  // the reader takes the fields written for its descriptor, read ahead or forwarded
  reader_takes_written_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used |-> in_use_q[lookup_desc] &&
      (lookup_lost[0] || ({lookup_pages, lookup_src, lookup_cls} == static_q[lookup_desc])));

  lost_static_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used && lookup_lost[0] && (lookup_desc < DESC_W'(INORDER_DESCRIPTORS)) |->
      record_pages == static_q[lookup_desc][NODE_W+CLASS_W+:PAGE_W]);

  // A record word with a double error beside a lost table word has no outcome of its own,
  // so a test that reaches it stops here.
  lost_record_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used |->
      !(lookup_lost[0] && (lookup_desc < DESC_W'(INORDER_DESCRIPTORS)) && record_double[0]) &&
      !(lookup_lost[1] && record_double[1]));

  // a progress word is read only once its first page is held
  lost_progress_holds_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_used && lookup_lost[1] |-> desc_pages_q[lookup_desc] != '0);

  // a walk ends on the last page its descriptor holds
  walk_returns_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_end |-> desc_pages_q[reader_desc] == PAGE_COUNT_W'(1));

  // store accounting
  inorder_region_bound :
  assert property (@(posedge clk) disable iff (!rst_n) region_used <= PAGE_W'(INORDER_PAGES));

  inorder_pages_within_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      inorder_pages_held <= PAGE_COUNT_W'(region_used));

  reserved_pages_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !reserved_over);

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

  descriptor_never_double_used :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> !in_use_q[init_desc]);

  // ordering, unless a bench puts wrong numbers on purpose (+source_faults)
  bit source_faults;

  initial source_faults = $test$plusargs("source_faults");

  // A FLOW_RESET without a FLOW_FENCE of the same flow since its last reset leaves that flow
  // unspecified, because packets sent before it can still land with the old numbers and move
  // the expected number. The ordering check stands down for that flow from the cycle after
  // the reset. The flow counts as drained again only at its next reset that follows a
  // FLOW_FENCE of it, because only that procedure waits for every packet sent before to be
  // acknowledged, so the check resumes there and at rst_n.
  logic [FLOWS-1:0] fence_written_q;
  logic [FLOWS-1:0] unfenced_q;
  logic reset_named;
  logic [$clog2(FLOWS)-1:0] reset_flow;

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

  unreserved_head_expected :
  assert property (@(posedge clk) disable iff (!rst_n || source_faults)
      !protocol_error || unfenced_q[protocol_flow]);

  reserved_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_take && decide_reserved |-> !slot_valid[decide_src[SOURCE_W-1:0]]);

  // a source hears of its release through the ack mesh, so its slot is empty in the next cycle
  slot_free_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_released_q && slot_valid[released_source_q]));

  reserved_not_from_own_node :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_take && decide_reserved |-> decide_src != node_id);

  source_in_mesh :
  assert property (@(posedge clk) disable iff (!rst_n) decide_take |-> 32'(decide_src) < NODES);

  // writer page start flags
  always_comb begin
    page_flags_match = 1'b1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (page_start[v] != (index[v][OFFSET_W-1:0] == '0)) page_flags_match = 1'b0;
    end
  end

  writer_page_start_flags :
  assert property (@(posedge clk) disable iff (!rst_n) page_flags_match);

  // buffers and queues
  landing_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      occupancy_q[link_vc] < (SLOT_W + 2)'(VC_DEPTH) || !link_valid);

  ready_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready_count <= READY_COUNT_W'(READY_DEPTH));

  ack_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ack_count <= ACK_COUNT_W'(ACK_DEPTH));

  // handshakes
  axis_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tkeep, tlast, tuser}
  ));

  ack_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      ack_valid && !ack_ready |=> ack_valid && $stable(
      ack_msg
  ));

  // class tiers
  held_class_goes_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_take && decide_front && !decide_reserved && !decide_discard && hold_valid &&
      class_request[hold_cls] |-> decide_cls == hold_cls);

  // a head taken off the link ends the hold, so the next head of its class is picked again
  link_take_ends_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_take && !decide_front && !decide_discard |=> !hold_valid);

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

  discard_stores_only_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_discard && init_valid |-> init_desc >= DESC_W'(INORDER_DESCRIPTORS));

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !tvalid && !credit_valid && !ack_valid);

endmodule

bind phk_egress phk_egress_checker #(
    .NODES(NODES),
    .DESCS(DESCS)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .node_id           (node_id),
    .link_valid        (from_router.valid),
    .link_vc           (from_router.vc),
    .credit_valid      (from_router.credit_valid),
    .pop_valid         (pop_valid),
    .pop_vc            (pop_vc),
    .tvalid            (m_axis.tvalid),
    .tready            (m_axis.tready),
    .tdata             (m_axis.tdata),
    .tkeep             (m_axis.tkeep),
    .tlast             (m_axis.tlast),
    .tuser             (m_axis.tuser),
    .ack_valid         (ack_out.valid),
    .ack_ready         (ack_out.ready),
    .ack_msg           (ack_out.msg),
    .decide_take       (u_decide.take),
    .decide_front      (u_decide.take_front),
    .decide_reserved   (u_decide.reserved),
    .decide_cls        (u_decide.hdr.cls),
    .hold_valid        (u_decide.hold_q),
    .hold_cls          (u_decide.hold_cls_q),
    .class_request     (u_decide.class_request),
    .bucket            (u_decide.bucket_q),
    .c0_burst          (cfg.c0_burst),
    .decide_discard    (discard),
    .decide_src        (u_decide.hdr.src),
    .slot_valid        (u_decide.slot_valid_q),
    .protocol_error    (protocol_error),
    .protocol_flow     (u_decide.write_last_flow_q),
    .flow_reset        (cfg.flow_reset),
    .region_used       (region_used),
    .init_valid        (init.valid),
    .init_desc         (init.desc),
    .init_pages        (init.pages),
    .init_src          (init.src),
    .init_cls          (init.cls),
    .lookup_used       (lookup.used),
    .lookup_desc       (lookup.desc),
    .lookup_pages      (lookup.pages),
    .lookup_src        (lookup.src),
    .lookup_cls        (lookup.cls),
    .lookup_lost       (desc_lost),
    .record_pages      (record_pages),
    .record_double     (u_desc.record_double),
    .pool_release_valid(retire.pool_valid),
    .pool_release_id   (retire.pool_id),
    .slot_release_valid(retire.slot_valid),
    .slot_release_src  (retire.slot_src),
    .alloc_valid       (alloc_valid),
    .alloc_page        (free_page),
    .alloc_desc        (u_writer.write_desc),
    .free_count        (free_count),
    .release_valid     (release_valid),
    .release_first     (release_first),
    .release_count     (release_count),
    .abandon_valid     (abandon_valid),
    .abandon_desc      (abandon_desc),
    .walking           (u_reader.walking),
    .walk_end          (u_reader.walk_end),
    .reader_desc       (u_reader.desc_q),
    .ready_count       (ready.count),
    .ack_count         (u_decide.ack_count_q),
    .page_start        (u_writer.page_start_q),
    .index             (u_writer.index_q)
);
