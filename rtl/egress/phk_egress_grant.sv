module phk_egress_grant
  import phk_pkg::*;
#(
    parameter int unsigned NODES = 16,
    localparam int unsigned SOURCE_W = $clog2(NODES),
    localparam int unsigned POOL_PAGES = pool_pages(NODES),
    localparam int unsigned NEED_W = $clog2(MAX_COST_PAGES + 1),
    localparam int unsigned QUOTA_W = WEIGHT_W + 2,
    localparam int unsigned REFILL_W = QUOTA_W + 3
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic       [     NODE_W-1:0]               node_id,
    input  logic       [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
           phk_space_if.rx                             space_in,
    output logic                                       grant_valid,
    output space_msg_t                                 grant_msg,
    input  logic                                       grant_taken,
    output logic                                       wanted,
    output logic       [   SOURCE_W-1:0]               chosen_source,
    input  logic                                       wanted_sent,
    input  logic       [   SOURCE_W-1:0]               wanted_source,
    output logic                                       protocol_valid,
    output logic       [   DETAIL_W-1:0]               protocol_detail
);

  typedef logic signed [QUOTA_W-1:0] quota_t;
  typedef logic signed [REFILL_W-1:0] refill_t;

  // pool and leases
  logic [PAGE_W-1:0] pool_free_q;
  logic [PAGE_W-1:0] lease_q[NODES];

  // pending requests, one per source
  logic [NODES-1:0] pending_valid_q;
  logic [CLASS_W-1:0] pending_cls_q[NODES];
  logic [NEED_W-1:0] pending_need_q[NODES];

  // chosen request
  logic chosen_valid_q;
  logic [SOURCE_W-1:0] chosen_source_q;
  logic [CLASS_W-1:0] chosen_cls_q;
  logic [NEED_W-1:0] chosen_need_q;

  // weighted round robin state
  quota_t quota_q[NUM_CLASSES];
  logic [CLASS_W-1:0] class_ptr_q;
  logic [SOURCE_W-1:0] source_ptr_q[NUM_CLASSES];

  // per class summary, one cycle behind the pending requests
  logic [NUM_CLASSES-1:0] summary_any_q;
  logic [SOURCE_W-1:0] summary_source_q[NUM_CLASSES];
  logic [NEED_W-1:0] summary_need_q[NUM_CLASSES];

  logic grant_valid_q;
  space_msg_t grant_msg_q;
  logic protocol_valid_q;
  logic [DETAIL_W-1:0] protocol_detail_q;

  // arriving message, whose dest and wanted bits are not read
  // verilator lint_off UNUSEDSIGNAL
  space_msg_t message;
  // verilator lint_on UNUSEDSIGNAL
  logic known_origin;
  logic [SOURCE_W-1:0] origin;
  logic origin_busy;
  logic need_legal;
  logic request_accept;
  logic return_accept;
  logic unexpected;

  assign space_in.ready = 1'b1;
  assign message = space_in.msg;
  assign known_origin = (32'(message.origin) < NODES);
  assign origin = SOURCE_W'(message.origin);
  assign origin_busy = pending_valid_q[origin] || (chosen_valid_q && chosen_source_q == origin);
  assign need_legal = (message.pages != '0) && (32'(message.pages) <= MAX_COST_PAGES);

  assign request_accept = space_in.valid && known_origin && (message.kind == SPACE_REQUEST)
      && need_legal && !origin_busy;
  assign return_accept = space_in.valid && known_origin && (message.kind == SPACE_RETURN)
      && (message.pages <= lease_q[origin]);
  assign unexpected = space_in.valid && !request_accept && !return_accept;

  // grant of the chosen request
  logic chosen_fits;
  logic output_free;
  logic grant_fire;

  assign chosen_fits = (pool_free_q >= PAGE_W'(chosen_need_q));
  assign output_free = !grant_valid_q || grant_taken;
  assign grant_fire = chosen_valid_q && chosen_fits && output_free;
  assign wanted = chosen_valid_q && !chosen_fits;
  assign chosen_source = chosen_source_q;

  // bit i of the result is the or of bits below i, in log depth
  function automatic logic [NODES-1:0] below(logic [NODES-1:0] bits);
    logic [NODES-1:0] result;
    result = bits << 1;
    for (int unsigned shift = 1; shift < NODES; shift *= 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // round robin pick per class
  logic [NUM_CLASSES-1:0] pick_any;
  logic [SOURCE_W-1:0] pick_source[NUM_CLASSES];
  logic [NEED_W-1:0] pick_need[NUM_CLASSES];

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_pick
    logic [NODES-1:0] requests;
    logic [NODES-1:0] after_ptr;
    logic [NODES-1:0] masked;
    logic [NODES-1:0] onehot;

    always_comb begin
      for (int unsigned s = 0; s < NODES; s++) begin
        requests[s] = pending_valid_q[s] && (pending_cls_q[s] == CLASS_W'(c));
      end
    end

    assign after_ptr = ~((NODES'(2) << source_ptr_q[c]) - NODES'(1));
    assign masked = requests & after_ptr;
    assign onehot = (masked != '0) ? (masked & ~below(masked)) : (requests & ~below(requests));
    assign pick_any[c] = (requests != '0);

    always_comb begin
      pick_source[c] = '0;
      pick_need[c] = '0;
      for (int unsigned s = 0; s < NODES; s++) begin
        if (onehot[s]) begin
          pick_source[c] = pick_source[c] | SOURCE_W'(s);
          pick_need[c] = pick_need[c] | pending_need_q[s];
        end
      end
    end
  end

  // class choice from the summary
  logic [NUM_CLASSES-1:0] weighted;
  logic [NUM_CLASSES-1:0] funded;
  logic [NUM_CLASSES-1:0] waiting;
  logic [NUM_CLASSES-1:0] jump_blocked;
  logic choose;
  logic refill;
  logic refill_jump;
  logic [CLASS_W-1:0] choose_cls;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      weighted[c] = (class_weight[c] != '0);
      funded[c] = summary_any_q[c] && weighted[c] && (quota_q[c] > 0);
      jump_blocked[c] = (refill_t'(quota_q[c]) + refill_t'({class_weight[c], 3'b000}) > 0);
    end
    waiting = summary_any_q & weighted;
  end

  // Classes of weight 0 are searched from the class after the pointer, so that they
  // take turns when no weighted class waits.
  always_comb begin
    choose_cls = '0;
    if (funded != '0) begin
      for (int i = NUM_CLASSES - 1; i >= 0; i--) begin
        if (funded[CLASS_W'(class_ptr_q + CLASS_W'(i))]) choose_cls = class_ptr_q + CLASS_W'(i);
      end
    end else begin
      for (int i = NUM_CLASSES; i >= 1; i--) begin
        if (summary_any_q[CLASS_W'(class_ptr_q + CLASS_W'(i))]) begin
          choose_cls = class_ptr_q + CLASS_W'(i);
        end
      end
    end
  end

  // A refill adds eight weights at once when eight single refills would leave every
  // waiting class without quota, so a choice takes at most 16 refill cycles.
  assign refill = !chosen_valid_q && (funded == '0) && (waiting != '0);
  assign refill_jump = ((jump_blocked & waiting) == '0);
  assign choose = !chosen_valid_q && !refill && (summary_any_q != '0);

  // summary registers, held while quotas refill
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      summary_any_q <= '0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        summary_source_q[c] <= '0;
        summary_need_q[c] <= '0;
      end
    end else if (!refill) begin
      summary_any_q <= pick_any;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        summary_source_q[c] <= pick_source[c];
        summary_need_q[c] <= pick_need[c];
      end
    end
  end

  // quotas and pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_ptr_q <= '0;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        quota_q[c] <= '0;
        source_ptr_q[c] <= SOURCE_W'(NODES - 1);
      end
    end else if (refill) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        refill_t gained;
        gained = refill_t'(quota_q[c]) + (refill_jump ? refill_t'({class_weight[c], 3'b000})
                                                        : refill_t'({1'b0, class_weight[c]}));
        quota_q[c] <= (gained > refill_t'({1'b0, class_weight[c]}))
            ? quota_t'({1'b0, class_weight[c]}) : quota_t'(gained);
      end
    end else if (choose) begin
      class_ptr_q <= choose_cls;
      source_ptr_q[choose_cls] <= summary_source_q[choose_cls];
      if (funded != '0) begin
        quota_q[choose_cls] <= quota_q[choose_cls] - quota_t'({1'b0, summary_need_q[choose_cls]});
      end
    end
  end

  // chosen request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_valid_q <= 1'b0;
      chosen_source_q <= '0;
      chosen_cls_q <= '0;
      chosen_need_q <= '0;
    end else if (choose) begin
      chosen_valid_q <= 1'b1;
      chosen_source_q <= summary_source_q[choose_cls];
      chosen_cls_q <= choose_cls;
      chosen_need_q <= summary_need_q[choose_cls];
    end else if (grant_fire) begin
      chosen_valid_q <= 1'b0;
    end
  end

  // pending requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid_q <= '0;
      for (int unsigned s = 0; s < NODES; s++) begin
        pending_cls_q[s] <= '0;
        pending_need_q[s] <= '0;
      end
    end else begin
      if (choose) pending_valid_q[summary_source_q[choose_cls]] <= 1'b0;
      if (request_accept) begin
        pending_valid_q[origin] <= 1'b1;
        pending_cls_q[origin] <= message.cls;
        pending_need_q[origin] <= NEED_W'(message.pages);
      end
    end
  end

  // Leases change only at the grant source and the return origin, so two shared adders
  // serve every source. The grant adder also takes a return from the same source.
  logic [PAGE_W-1:0] grant_lease;
  logic [PAGE_W-1:0] return_lease;
  logic return_same;

  assign return_same = return_accept && (origin == chosen_source_q);
  assign grant_lease = lease_q[chosen_source_q] + PAGE_W'(chosen_need_q)
      - (return_same ? message.pages : '0);
  assign return_lease = lease_q[origin] - message.pages;

  // pool and leases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_free_q <= PAGE_W'(POOL_PAGES);
      for (int unsigned s = 0; s < NODES; s++) lease_q[s] <= '0;
    end else begin
      pool_free_q <= pool_free_q + (return_accept ? message.pages : '0)
          - (grant_fire ? PAGE_W'(chosen_need_q) : '0);
      for (int unsigned s = 0; s < NODES; s++) begin
        if (grant_fire && chosen_source_q == SOURCE_W'(s)) begin
          lease_q[s] <= grant_lease;
        end else if (return_accept && origin == SOURCE_W'(s)) begin
          lease_q[s] <= return_lease;
        end
      end
    end
  end

  // recall of idle leases
  // A grant needs the chosen request to fit and a recall needs it not to, so the two
  // never compete for the output and a grant ready to go is never held by a recall.
  logic [NODES-1:0] recalled_q;
  logic [NODES-1:0] recalled;
  logic [NODES-1:0] lease_held;
  logic [NODES-1:0] recall_candidates;
  logic [NODES-1:0] recall_onehot;
  logic [SOURCE_W-1:0] recall_source;
  logic recall_fire;

  always_comb begin
    for (int unsigned s = 0; s < NODES; s++) lease_held[s] = (lease_q[s] != '0);
  end

  // A wanted acknowledgement is reported from a register in the cycle after the decision
  // unit takes it, and its source is passed over from then on as after a RECALL. A RECALL
  // made in the cycle the acknowledgement is taken can still go to the same source.
  assign recalled = recalled_q | (wanted_sent ? (NODES'(1) << wanted_source) : '0);
  assign recall_candidates = lease_held & ~recalled & ~(NODES'(1) << chosen_source_q);
  assign recall_onehot = recall_candidates & ~below(recall_candidates);
  assign recall_fire = wanted && (recall_candidates != '0) && output_free;

  always_comb begin
    recall_source = '0;
    for (int unsigned s = 0; s < NODES; s++) begin
      if (recall_onehot[s]) recall_source = recall_source | SOURCE_W'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recalled_q <= '0;
    end else if (choose) begin
      recalled_q <= '0;
    end else begin
      recalled_q <= recalled | (recall_fire ? recall_onehot : '0);
    end
  end

  // grant or recall message, held until the queue takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_msg_q <= '0;
    end else if (grant_fire) begin
      grant_valid_q <= 1'b1;
      grant_msg_q.dest <= NODE_W'(chosen_source_q);
      grant_msg_q.origin <= node_id;
      grant_msg_q.kind <= SPACE_GRANT;
      grant_msg_q.cls <= chosen_cls_q;
      grant_msg_q.pages <= PAGE_W'(chosen_need_q);
      grant_msg_q.wanted <= 1'b0;
    end else if (recall_fire) begin
      grant_valid_q <= 1'b1;
      grant_msg_q.dest <= NODE_W'(recall_source);
      grant_msg_q.origin <= node_id;
      grant_msg_q.kind <= SPACE_RECALL;
      grant_msg_q.cls <= '0;
      grant_msg_q.pages <= '0;
      grant_msg_q.wanted <= 1'b0;
    end else if (grant_taken) begin
      grant_valid_q <= 1'b0;
    end
  end

  assign grant_valid = grant_valid_q;
  assign grant_msg = grant_msg_q;

  // unexpected message report
  // The detail keeps two bits of the kind, so an unexpected RECALL reads as kind 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      protocol_valid_q <= 1'b0;
      protocol_detail_q <= '0;
    end else begin
      protocol_valid_q <= unexpected;
      protocol_detail_q <= {2'b00, message.origin, 2'b00, message.cls, 1'b0, 1'b1,
                            2'(message.kind)};
    end
  end

  assign protocol_valid = protocol_valid_q;
  assign protocol_detail = protocol_detail_q;

endmodule
