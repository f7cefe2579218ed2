module phk_egress_reader
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter int unsigned DESCS = DESCRIPTORS
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                       [ NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight,
    input  logic                       [      RATE_W-1:0]               c0_rate,
    input  logic                       [     BURST_W-1:0]               c0_burst,
    input  logic                                                        port_flit,
           phk_egress_ready_if.reader                                   ready,
           phk_egress_lookup_if.reader                                  lookup,
    input  logic                       [             1:0]               lookup_lost,
    input  logic                       [      PAGE_W-1:0]               record_first,
    input  logic                       [      PAGE_W-1:0]               record_last,
           phk_egress_progress_if.rx                                    progress,
    output logic                       [      PAGE_W-1:0]               next_lookup,
    input  logic                       [      PAGE_W-1:0]               next_page,
    input  logic                                                        link_valid,
    input  logic                       [      PAGE_W-1:0]               link_from,
    input  logic                       [      PAGE_W-1:0]               link_to,
    output logic                                                        busy,
           phk_egress_read_if.tx                                        read,
    output logic                       [STORE_ADDR_W-1:0]               store_addr,
    output logic                                                        release_valid,
    output logic                       [      PAGE_W-1:0]               release_first,
    output logic                       [      PAGE_W-1:0]               release_last,
    output logic                       [PAGE_COUNT_W-1:0]               release_count,
           phk_egress_retire_if.reader                                  retire,
    output logic                                                        abandon_valid,
    output logic                       [      DESC_W-1:0]               abandon_desc,
    output logic                                                        dropped,
    output logic                                                        dropped_fenced,
    output logic                                                        lost_retired,
    output logic                       [    DETAIL_W-1:0]               detail
);

  // packet being read, with its descriptor fields held locally
  logic current_q;
  logic bypass_q;
  logic whole_q;
  logic drop_q;
  logic fenced_q;
  logic [DESC_W-1:0] desc_q;
  logic [PAGE_W-1:0] first_page_q;
  logic [PAGE_W-1:0] last_page_q;
  logic [LEN_W-1:0] written_q;
  logic complete_q;
  logic error_q;
  logic error_tail_q;
  logic [NODE_W-1:0] src_q;
  logic [CLASS_W-1:0] cls_q;

  // a packet whose table word is lost is retired unread, walking its chain when the
  // progress word is the one lost
  logic lost_q;
  logic walk_q;
  logic walk_started_q;
  logic [PAGE_W-1:0] walk_page_q;
  logic walking;
  logic walk_step;
  logic walk_end;
  logic [PAGE_W-1:0] walk_page;
  logic head_walk;

  logic [LEN_W-1:0] index_q;
  logic [LEN_W-1:0] len_q;
  logic [LEN_W-1:0] left;
  logic [PAGE_W-1:0] page_q;
  logic [PAGE_W-1:0] following_q;

  logic progress_current;
  logic progress_head;
  logic [PAGE_W-1:0] first_page;
  logic [PAGE_W-1:0] last_page;
  logic [LEN_W-1:0] written;
  logic [LEN_W-1:0] readable;
  logic complete;
  logic error;
  logic error_tail;

  ready_entry_t head;
  logic head_valid;
  logic head_ready;
  logic pop;
  logic queues_empty;
  logic started;
  logic skip;
  logic available;
  logic is_last;
  logic page_start;
  logic no_read;
  logic issue;
  logic finish;
  logic load;
  logic [PAGE_W-1:0] issue_page;
  logic [PAGE_W-1:0] pages_done;
  logic [PAGE_COUNT_W-1:0] pages_held;

  // The writer's progress reaches the descriptor table a cycle late, so the fields of the
  // current packet are taken from the progress word whenever it names that packet.
  assign progress_current = progress.valid && (progress.desc == desc_q);
  assign first_page = progress_current ? progress.first_page : first_page_q;
  assign last_page = progress_current ? progress.page : last_page_q;
  assign written = progress_current ? progress.written : written_q;
  assign complete = progress_current ? progress.tail : complete_q;
  assign error = error_q || (progress_current && progress.error);
  assign error_tail = progress_current ? progress.error_tail : error_tail_q;

  assign busy = current_q || !queues_empty;
  assign lookup.desc = head.desc;
  assign lookup.used = pop;
  assign next_lookup = walking ? walk_page : page_q;
  assign pages_done = PAGE_W'(index_q >> OFFSET_W);
  assign pages_held = PAGE_COUNT_W'(pages_for(written)) - PAGE_COUNT_W'(pages_done);

  // An error-tailed packet whose output has not started is dropped instead of sent. A
  // packet bypassed whole already has its beat with TLAST in the output register, so discard
  // does not skip it and it finishes as delivered.
  assign started = (index_q != '0) || bypass_q;
  assign skip = current_q && !walk_q &&
      ((read.discard && !whole_q) || drop_q || lost_q || (!started && complete && error_tail));
  assign abandon_valid = skip || (walking && !walk_started_q);
  assign abandon_desc = desc_q;

  // The writer is stopped in the first cycle of a walk, and the progress word of its last
  // pop still moves the last page in that cycle.
  assign walking = current_q && walk_q;
  assign walk_page = walk_started_q ? walk_page_q : first_page;
  assign walk_step = walking;
  assign walk_end = walk_step && (walk_page == last_page);

  // The newest flit of a progress word is written to the store in that same cycle. A
  // bypassed head is not read, so it counts at once.
  assign readable = progress_current ? progress.written - 1'b1 : written_q;
  assign available = (index_q < readable) || (no_read && (written != '0));
  assign is_last = complete && ((index_q + 1'b1) == written);
  assign page_start = (index_q[OFFSET_W-1:0] == '0);
  assign no_read = bypass_q && (index_q == '0);
  assign issue = current_q && !walk_q && !skip && available && (no_read || read.room);
  assign finish = (issue && is_last) || skip || walk_end;
  assign load = !current_q || finish;

  // class queues and tiers
  phk_egress_classes #(
      .DESCS(DESCS)
  ) u_classes (
      .clk         (clk),
      .rst_n       (rst_n),
      .class_weight(class_weight),
      .c0_rate     (c0_rate),
      .c0_burst    (c0_burst),
      .port_flit   (port_flit),
      .discard     (read.discard),
      .reader_left (left),
      .ready       (ready),
      .head_valid  (head_valid),
      .head        (head),
      .pop         (pop),
      .empty       (queues_empty)
  );

  // declared flits of the current packet still to read, for the class choice
  assign left = (current_q && (index_q < len_q)) ? len_q - index_q : '0;

  // a packet appended alone to idle queues without its static word may wait a cycle for it
  assign head_ready = head_valid && lookup.valid;
  assign pop = load && head_ready;

  always_comb begin
    if (index_q == '0) begin
      issue_page = first_page;
    end else if (page_start) begin
      issue_page = following_q;
    end else begin
      issue_page = page_q;
    end
  end

  // store read
  assign read.valid = issue && !no_read;
  assign store_addr = {issue_page, index_q[OFFSET_W-1:0]};
  assign read.last  = is_last;
  assign read.error = error;
  assign read.src   = src_q;
  assign read.cls   = cls_q;

  // page return, one page as it is read or the rest of the chain when abandoned
  always_comb begin
    release_valid = 1'b0;
    release_first = issue_page;
    release_last  = issue_page;
    release_count = PAGE_COUNT_W'(1);
    if (walk_step) begin
      release_valid = 1'b1;
      release_first = walk_page;
      release_last  = walk_page;
    end else if (abandon_valid) begin
      release_valid = (pages_held != '0);
      release_last  = last_page;
      release_count = pages_held;
    end else if (issue && ((index_q[OFFSET_W-1:0] == OFFSET_W'(PAGE_FLITS - 1)) || is_last)) begin
      release_valid = 1'b1;
    end
  end

  // the acknowledgement of every packet the reader finishes, delivered or retired
  assign retire.valid = finish;
  assign retire.desc = desc_q;

  assign dropped = skip && !lost_q;
  assign dropped_fenced = dropped && fenced_q;
  assign lost_retired = finish && lost_q;
  assign detail = {8'(src_q), 4'(cls_q), 4'(index_q)};

  // next packet from the ready queue
  assign progress_head = progress.valid && (progress.desc == head.desc);
  assign head_walk = lookup_lost[1] && !progress_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_q <= 1'b0;
    end else if (load) begin
      current_q <= head_ready;
    end
  end

  // A progress word for the head in the take cycle replaces the whole table 3 read, error
  // flag included, because that read may come from a word lost in both copies.
  always_ff @(posedge clk) begin
    if (load) begin
      bypass_q <= head.bypass;
      whole_q <= head.whole;
      drop_q <= head.drop;
      fenced_q <= head.fenced;
      desc_q <= head.desc;
      len_q <= head.len;
      first_page_q <= progress_head ? progress.first_page : lookup.first_page;
      last_page_q <= progress_head ? progress.page : lookup.last_page;
      written_q <= progress_head ? progress.written : lookup.written;
      complete_q <= progress_head ? progress.tail : lookup.complete;
      error_q <= progress_head ? progress.error : lookup.error;
      error_tail_q <= progress_head ? progress.error_tail : lookup.error_tail;
      src_q <= lookup.src;
      cls_q <= lookup.cls;
      lost_q <= lookup_lost != '0;
      walk_q <= head_walk;
      if (head_walk) begin
        first_page_q <= record_first;
        last_page_q  <= record_last;
      end
      // a packet whose static word is lost is retired unread and reports only the read
      if (lookup_lost[0]) begin
        src_q <= '0;
        cls_q <= '0;
      end
    end else begin
      first_page_q <= first_page;
      last_page_q <= last_page;
      written_q <= written;
      complete_q <= complete;
      error_q <= error;
      error_tail_q <= error_tail;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      walk_started_q <= 1'b0;
    end else if (walk_step) begin
      walk_started_q <= 1'b1;
      walk_page_q <= next_page;
    end
  end

  // The link of the page being read is fetched a cycle ahead, off the store address path.
  // A page is read for at least four cycles, so the copy is current when the page ends.
  always_ff @(posedge clk) begin
    following_q <= (link_valid && (link_from == page_q)) ? link_to : next_page;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q <= '0;
      page_q  <= '0;
    end else if (finish) begin
      index_q <= '0;
    end else if (issue) begin
      index_q <= index_q + 1'b1;
      page_q  <= issue_page;
    end
  end

endmodule
