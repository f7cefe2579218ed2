module phk_egress_reader
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic         [      NODE_W-1:0] node_id,
    input  logic                            head_valid,
    input  ready_entry_t                    head,
    output logic                            head_pop,
    output logic         [      DESC_W-1:0] lookup_desc,
    input  logic         [      PAGE_W-1:0] lookup_first_page,
    input  logic         [      PAGE_W-1:0] lookup_last_page,
    input  logic         [       LEN_W-1:0] lookup_written,
    input  logic                            lookup_complete,
    input  logic                            lookup_error,
    input  logic                            lookup_error_tail,
    input  logic         [      PAGE_W-1:0] lookup_pages,
    input  logic         [      NODE_W-1:0] lookup_src,
    input  logic         [     CLASS_W-1:0] lookup_cls,
    input  logic                            progress_valid,
    input  logic         [      DESC_W-1:0] progress_desc,
    input  logic         [      PAGE_W-1:0] progress_first_page,
    input  logic         [      PAGE_W-1:0] progress_page,
    input  logic         [       LEN_W-1:0] progress_written,
    input  logic                            progress_tail,
    input  logic                            progress_error,
    input  logic                            progress_error_tail,
    output logic         [      PAGE_W-1:0] next_lookup,
    input  logic         [      PAGE_W-1:0] next_page,
    input  logic                            link_valid,
    input  logic         [      PAGE_W-1:0] link_from,
    input  logic         [      PAGE_W-1:0] link_to,
    input  logic                            discard,
    input  logic                            ack_room,
    input  logic                            beat_room,
    output logic                            busy,
    output logic                            store_read,
    output logic         [STORE_ADDR_W-1:0] store_addr,
    output logic                            issue_last,
    output logic                            issue_error,
    output logic         [      NODE_W-1:0] issue_src,
    output logic         [     CLASS_W-1:0] issue_cls,
    output logic                            release_valid,
    output logic         [      PAGE_W-1:0] release_first,
    output logic         [      PAGE_W-1:0] release_last,
    output logic         [PAGE_COUNT_W-1:0] release_count,
    output logic         [      PAGE_W-1:0] region_release,
    output logic                            pool_release_valid,
    output logic         [      POOL_W-1:0] pool_release_id,
    output logic                            slot_release_valid,
    output logic         [      NODE_W-1:0] slot_release_src,
    output logic                            ack_valid,
    output ack_msg_t                        ack_msg,
    output logic                            abandon_valid,
    output logic         [      DESC_W-1:0] abandon_desc,
    output logic                            dropped,
    output logic         [    DETAIL_W-1:0] detail
);

  // packet being read, with its descriptor fields held locally
  logic current_q;
  logic bypass_q;
  logic drop_q;
  logic reserved_q;
  logic [DESC_W-1:0] desc_q;
  logic [PAGE_W-1:0] first_page_q;
  logic [PAGE_W-1:0] last_page_q;
  logic [LEN_W-1:0] written_q;
  logic complete_q;
  logic error_q;
  logic error_tail_q;
  logic [PAGE_W-1:0] declared_pages_q;
  logic [NODE_W-1:0] src_q;
  logic [CLASS_W-1:0] cls_q;

  logic [LEN_W-1:0] index_q;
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
  assign progress_current = progress_valid && (progress_desc == desc_q);
  assign first_page = progress_current ? progress_first_page : first_page_q;
  assign last_page = progress_current ? progress_page : last_page_q;
  assign written = progress_current ? progress_written : written_q;
  assign complete = progress_current ? progress_tail : complete_q;
  assign error = error_q || (progress_current && progress_error);
  assign error_tail = progress_current ? progress_error_tail : error_tail_q;

  assign busy = current_q;
  assign lookup_desc = head.desc;
  assign next_lookup = page_q;
  assign pages_done = PAGE_W'(index_q >> OFFSET_W);
  assign pages_held = PAGE_COUNT_W'(pages_for(written)) - PAGE_COUNT_W'(pages_done);

  // an error-tailed packet whose output has not started is dropped instead of sent
  assign started = (index_q != '0) || bypass_q;
  assign skip = current_q && (discard || drop_q || (!started && complete && error_tail));
  assign abandon_valid = skip && ack_room;
  assign abandon_desc = desc_q;

  // The newest flit of a progress word is written to the store in that same cycle. A
  // bypassed head is not read, so it counts at once.
  assign readable = progress_current ? progress_written - 1'b1 : written_q;
  assign available = (index_q < readable) || (no_read && (written != '0));
  assign is_last = complete && ((index_q + 1'b1) == written);
  assign page_start = (index_q[OFFSET_W-1:0] == '0);
  assign no_read = bypass_q && (index_q == '0);
  assign issue = current_q && !skip && available && (no_read || beat_room) &&
      (!is_last || ack_room);
  assign finish = (issue && is_last) || abandon_valid;
  assign load = !current_q || finish;
  assign head_pop = load && head_valid;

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
  assign store_read  = issue && !no_read;
  assign store_addr  = {issue_page, index_q[OFFSET_W-1:0]};
  assign issue_last  = is_last;
  assign issue_error = error;
  assign issue_src   = src_q;
  assign issue_cls   = cls_q;

  // page return, one page as it is read or the rest of the chain when abandoned
  always_comb begin
    release_valid  = 1'b0;
    release_first  = issue_page;
    release_last   = issue_page;
    release_count  = PAGE_COUNT_W'(1);
    region_release = '0;
    if (abandon_valid) begin
      release_valid = (pages_held != '0);
      release_last  = last_page;
      release_count = pages_held;
      if (!reserved_q) region_release = declared_pages_q - pages_done;
    end else if (issue && ((index_q[OFFSET_W-1:0] == OFFSET_W'(PAGE_FLITS - 1)) || is_last)) begin
      release_valid = 1'b1;
      if (!reserved_q) region_release = is_last ? declared_pages_q - pages_done : PAGE_W'(1);
    end
  end

  // descriptor return
  assign pool_release_valid = finish && !reserved_q;
  assign pool_release_id = desc_q[POOL_W-1:0];
  assign slot_release_valid = finish && reserved_q;
  assign slot_release_src = NODE_W'(desc_q - DESC_W'(INORDER_DESCRIPTORS));

  always_comb begin
    ack_msg = '0;
    ack_msg.dest = src_q;
    ack_msg.acker = node_id;
    ack_msg.cls = cls_q;
    ack_msg.mode = MODE_RESERVED;
    ack_msg.kind = ACK_RELEASE;
  end

  assign ack_valid = finish && reserved_q;
  assign dropped = abandon_valid;
  assign detail = {8'(src_q), 4'(cls_q), 4'(index_q)};

  // next packet from the ready queue
  assign progress_head = progress_valid && (progress_desc == head.desc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_q <= 1'b0;
    end else if (load) begin
      current_q <= head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      bypass_q <= head.bypass;
      drop_q <= head.drop;
      reserved_q <= (head.desc >= DESC_W'(INORDER_DESCRIPTORS));
      desc_q <= head.desc;
      first_page_q <= progress_head ? progress_first_page : lookup_first_page;
      last_page_q <= progress_head ? progress_page : lookup_last_page;
      written_q <= progress_head ? progress_written : lookup_written;
      complete_q <= progress_head ? progress_tail : lookup_complete;
      error_q <= lookup_error || (progress_head && progress_error);
      error_tail_q <= progress_head ? progress_error_tail : lookup_error_tail;
      declared_pages_q <= lookup_pages;
      src_q <= lookup_src;
      cls_q <= lookup_cls;
    end else begin
      first_page_q <= first_page;
      last_page_q <= last_page;
      written_q <= written;
      complete_q <= complete;
      error_q <= error;
      error_tail_q <= error_tail;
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
