module phk_egress_classes
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter  int unsigned DESCS   = DESCRIPTORS,
    localparam int unsigned COUNT_W = $clog2(DESCS + 1)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                      [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    input  logic                      [     RATE_W-1:0]               c0_rate,
    input  logic                      [    BURST_W-1:0]               c0_burst,
    input  logic                                                      port_flit,
    input  logic                                                      discard,
    input  logic                      [      LEN_W-1:0]               reader_left,
           phk_egress_ready_if.reader                                 ready,
    output logic                                                      head_valid,
    output ready_entry_t                                              head,
    input  logic                                                      pop,
    output logic                                                      empty
);

  localparam int unsigned BUCKET_W = BURST_W + 8 + 2;
  localparam int unsigned NEAR_FLITS = 4;
  localparam int unsigned QUOTA_W = WEIGHT_W + 4;
  localparam logic signed [QUOTA_W-1:0] QUOTA_FLOOR = -(1 << (QUOTA_W - 2));

  // class queues, linked through the descriptors
  ready_entry_t front_q[NUM_CLASSES];
  logic [DESC_W-1:0] tail_q[NUM_CLASSES];
  logic [COUNT_W-1:0] count_q[NUM_CLASSES];
  ready_entry_t following_q[DESCS];
  logic queues_empty;

  // appends
  ready_entry_t first_in;
  logic fast;
  logic consumed_first;
  logic [1:0] joins;
  logic [NUM_CLASSES-1:0][1:0] class_joins;
  ready_entry_t class_first[NUM_CLASSES];
  ready_entry_t join_first[NUM_CLASSES];
  logic [DESC_W-1:0] join_last[NUM_CLASSES];

  // staged entry and the class chosen for the one after it
  logic staged_valid_q;
  ready_entry_t staged_q;
  logic choice_valid_q;
  logic [CLASS_W-1:0] choice_cls_q;
  logic take_room;
  logic from_list;
  logic from_fast;
  logic second_fast;
  logic [NUM_CLASSES-1:0] leave;
  ready_entry_t following_front;

  // class tiers
  logic [LEN_W:0] work;
  logic near;
  logic update;
  logic [NUM_CLASSES-1:0] candidates;
  ready_entry_t upcoming[NUM_CLASSES];
  logic signed [BUCKET_W-1:0] bucket_q;
  logic signed [BUCKET_W-1:0] bucket_next;
  logic signed [BUCKET_W-1:0] bucket_cap;
  logic signed [BUCKET_W-1:0] class0_cost;
  logic bucket_full_q;
  logic signed [BUCKET_W-1:0] bucket_left;
  logic bucket_ready;
  logic bucket_holds;
  logic in_profile;
  logic signed [QUOTA_W-1:0] quota_q[NUM_CLASSES];
  logic signed [QUOTA_W-1:0] quota_next[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] positive_q;
  logic [NUM_CLASSES-1:0] positive_next;
  logic [NUM_CLASSES-1:0] refill_positive_q;
  logic [NUM_CLASSES-1:0] refill_positive_next;
  logic [NUM_CLASSES-1:0] weight_set;
  logic [NUM_CLASSES-1:0] weight_set_q;
  logic [CLASS_W-1:0] pointer_q;
  logic [CLASS_W-1:0] pointer_next;
  logic [NUM_CLASSES-1:0] eligible;
  logic [NUM_CLASSES-1:0] refill_set;
  logic [NUM_CLASSES-1:0] weighted;
  logic [NUM_CLASSES-1:0] pick;
  logic [CLASS_W-1:0] picked_cls;
  logic pick_profile;
  logic refill;
  logic loaded;
  logic charge_q;
  logic charge_bucket_q;
  logic [CLASS_W-1:0] charge_cls_q;
  logic [LEN_W-1:0] charge_len_q;

  always_comb begin
    queues_empty = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (count_q[c] != '0) queues_empty = 1'b0;
    end
  end

  // At most two entries are appended in a cycle, the decided head and a promoted packet, each
  // of its own class. When nothing is queued or chosen the first goes to the reader straight
  // from the push register, as the head of an idle port, and the second is staged when the
  // reader takes the first at once. A pair meeting a staged entry goes through the queues.
  assign first_in = ready.append[0] ? ready.entry[0] : ready.entry[1];
  assign fast = !choice_valid_q && queues_empty && (ready.append != '0) &&
      !(staged_valid_q && (ready.append == 2'b11));

  assign head_valid = staged_valid_q || fast;
  assign head = staged_valid_q ? staged_q : first_in;
  assign empty = !staged_valid_q && queues_empty;

  // staging
  assign take_room = !staged_valid_q || pop;
  assign from_list = take_room && choice_valid_q;
  assign from_fast = fast && take_room && (staged_valid_q || !pop);
  assign second_fast = fast && !staged_valid_q && pop && (ready.append == 2'b11);
  assign consumed_first = fast && take_room;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      leave[c] = from_list && (choice_cls_q == CLASS_W'(c));
    end
  end

  assign following_front = following_q[front_q[choice_cls_q].desc];

  // entries joining the queue of their class
  always_comb begin
    joins = ready.append;
    if (consumed_first) begin
      if (ready.append[0]) joins[0] = 1'b0;
      else joins[1] = 1'b0;
    end
    if (second_fast) joins[1] = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic [1:0] mine;
      for (int i = 0; i < 2; i++) mine[i] = (ready.append_cls[i] == CLASS_W'(c));
      class_joins[c] = joins & mine;
      class_first[c] = (ready.append[0] && mine[0]) ? ready.entry[0] : ready.entry[1];
      join_first[c] = class_joins[c][0] ? ready.entry[0] : ready.entry[1];
      join_last[c] = class_joins[c][1] ? ready.entry[1].desc : ready.entry[0].desc;
    end
  end

  // The tables read the entry staged for the next cycle, which comes from registers only, so
  // the tier choice is not on the read address.
  always_comb begin
    ready.next_valid = staged_valid_q && !pop;
    ready.next = staged_q;
    if (from_list) begin
      ready.next_valid = 1'b1;
      ready.next = front_q[choice_cls_q];
    end else if (from_fast) begin
      ready.next_valid = 1'b1;
      ready.next = first_in;
    end else if (second_fast) begin
      ready.next_valid = 1'b1;
      ready.next = ready.entry[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid_q <= 1'b0;
    end else if (take_room) begin
      staged_valid_q <= from_list || from_fast || second_fast;
    end
  end

  always_ff @(posedge clk) begin
    if (take_room) staged_q <= ready.next;
  end

  // queue update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '{default: '0};
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count_q[c] <= count_q[c] - COUNT_W'(leave[c]) + COUNT_W'(class_joins[c][0]) +
            COUNT_W'(class_joins[c][1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_joins[c] != '0) begin
        tail_q[c] <= join_last[c];
      end
      if (leave[c] && (count_q[c] > COUNT_W'(1))) begin
        front_q[c] <= following_front;
      end else if ((leave[c] || (count_q[c] == '0)) && (class_joins[c] != '0)) begin
        front_q[c] <= join_first[c];
      end
      if ((class_joins[c] != '0) && (count_q[c] != COUNT_W'(leave[c]))) begin
        following_q[tail_q[c]] <= join_first[c];
      end
      if (class_joins[c] == 2'b11) begin
        following_q[ready.entry[0].desc] <= ready.entry[1];
      end
    end
  end

  // Class tiers. The next class is chosen a cycle before it is staged, and only when the
  // reader has at most NEAR_FLITS flits left of its current and staged packets, so that the
  // bucket and the quotas are those of the moment the packet is needed and not of a long
  // packet earlier. The choice counts the chosen front as gone and leaves out the appends of
  // a fast cycle, so it does not wait for the reader. Those that join a queue all the same
  // are chosen a cycle later.
  assign work   = (LEN_W + 1)'(reader_left) + (staged_valid_q ? (LEN_W + 1)'(staged_q.len) : '0);
  assign near   = discard || (work <= (LEN_W + 1)'(NEAR_FLITS));
  assign update = (!choice_valid_q || from_list) && near;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic gone;
      logic [COUNT_W:0] left;
      logic [1:0] joining;
      gone = choice_valid_q && (choice_cls_q == CLASS_W'(c));
      joining = fast ? '0 : 2'(ready.append[0] && (ready.append_cls[0] == CLASS_W'(c))) +
          2'(ready.append[1] && (ready.append_cls[1] == CLASS_W'(c)));
      left = (COUNT_W + 1)'(count_q[c]) - (COUNT_W + 1)'(gone) + (COUNT_W + 1)'(joining);
      candidates[c] = (left != '0);
      if (gone && (count_q[c] > COUNT_W'(1))) upcoming[c] = following_front;
      else if (!gone && (count_q[c] != '0)) upcoming[c] = front_q[c];
      else upcoming[c] = class_first[c];
      weight_set[c] = (class_weight[c] != '0);
    end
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

  // A class 0 packet is in profile when the bucket holds its whole length, or is full for a
  // packet longer than the burst, and the bucket may then go into debt. The bucket is charged
  // a cycle after the choice, so a choice in that cycle sees it less the pending charge and
  // not full. Choices come every cycle for short packets, and without the pending charge every
  // class 0 packet in profile would be followed by a weighted one. The full flag and the weight
  // flags are registered to keep the configuration inputs off the choice, so a new C0_BURST or
  // CLASS_WEIGHT takes effect a cycle later.
  assign bucket_cap = BUCKET_W'({c0_burst, 8'd0});
  assign class0_cost = BUCKET_W'({upcoming[0].len, 8'd0});
  assign bucket_ready = !(charge_q && charge_bucket_q);
  assign bucket_left = bucket_q - (bucket_ready ? '0 : BUCKET_W'({charge_len_q, 8'd0}));
  assign bucket_holds = (bucket_left >= class0_cost) || (bucket_full_q && bucket_ready);
  assign in_profile = candidates[0] && bucket_holds;

  // When no class with a packet has quota left every quota is refilled, in every cycle and not
  // only when a class is chosen. A refill that frees no class when the choice is due costs a
  // cycle of the choice, which the reader can spare while it still has more than three flits
  // to read, and this keeps the shares exact for packets longer than the weights. In discard
  // the packets are only retired, so the choice goes round the classes without the tiers.
  assign loaded = (work > (LEN_W + 1)'(3));

  always_comb begin
    pick = '0;
    pick_profile = 1'b0;
    refill = 1'b0;
    if (!update) begin
      refill = !discard && (candidates != '0) && ((candidates & positive_q) == '0);
    end else if (candidates != '0) begin
      if (discard) begin
        pick = rotate_pick(candidates, pointer_q);
      end else if (in_profile) begin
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
    picked_cls = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (pick[c]) picked_cls = CLASS_W'(c);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      choice_valid_q <= 1'b0;
    end else if (update || from_list) begin
      choice_valid_q <= (pick != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (update) choice_cls_q <= picked_cls;
  end

  // Class state. A choice is charged in the next cycle, so a class can overdraw its quota by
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
      quota_next[c] = refill ? filled : kept;
      positive_next[c] = (quota_next[c] > 0);
      refill_positive_next[c] = (quota_next[c] + weight > 0);
    end

    pointer_next = pointer_q;
    if (charge_q && !charge_bucket_q) begin
      pointer_next = positive_next[charge_cls_q] ? charge_cls_q : charge_cls_q + 1'b1;
    end else if (discard && (pick != '0)) begin
      pointer_next = picked_cls + 1'b1;
    end
  end

  // the bucket fills with every flit the port sends, so a slow sink does not widen class 0
  always_comb begin
    logic signed [BUCKET_W-1:0] filled;
    logic signed [BUCKET_W-1:0] gain;
    logic signed [BUCKET_W-1:0] cost;
    gain   = port_flit ? BUCKET_W'(c0_rate) : '0;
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
    end else begin
      bucket_q <= bucket_next;
      bucket_full_q <= (bucket_next >= bucket_cap);
      weight_set_q <= weight_set;
      quota_q <= quota_next;
      positive_q <= positive_next;
      refill_positive_q <= refill_positive_next;
      pointer_q <= pointer_next;
      charge_q <= (pick != '0) && !discard && !upcoming[picked_cls].drop;
    end
  end

  always_ff @(posedge clk) begin
    charge_bucket_q <= pick_profile;
    charge_cls_q <= picked_cls;
    charge_len_q <= upcoming[picked_cls].len;
  end

endmodule
