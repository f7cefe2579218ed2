module phk_egress_reader_flat
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic         [ NUM_CLASSES-1:0][    WEIGHT_W-1:0] class_weight,
    input  logic         [      RATE_W-1:0]                   c0_rate,
    input  logic         [     BURST_W-1:0]                   c0_burst,
    input  logic                                              port_flit,
    input  logic         [             1:0]                   ready_append,
    input  logic         [             1:0][     CLASS_W-1:0] ready_append_cls,
    input  ready_entry_t [             1:0]                   ready_entry,
    output logic                                              ready_next_valid,
    output ready_entry_t                                      ready_next,
    output logic         [      DESC_W-1:0]                   lookup_desc,
    output logic                                              lookup_used,
    input  logic                                              lookup_valid,
    input  logic         [      PAGE_W-1:0]                   lookup_first_page,
    input  logic         [      PAGE_W-1:0]                   lookup_last_page,
    input  logic         [       LEN_W-1:0]                   lookup_written,
    input  logic                                              lookup_complete,
    input  logic                                              lookup_error,
    input  logic                                              lookup_error_tail,
    input  logic         [      PAGE_W-1:0]                   lookup_pages,
    input  logic         [      NODE_W-1:0]                   lookup_src,
    input  logic         [     CLASS_W-1:0]                   lookup_cls,
    input  logic         [             1:0]                   lookup_lost,
    input  logic         [      PAGE_W-1:0]                   record_first,
    input  logic         [      PAGE_W-1:0]                   record_last,
    input  logic                                              progress_valid,
    input  logic         [      DESC_W-1:0]                   progress_desc,
    input  logic         [      PAGE_W-1:0]                   progress_first_page,
    input  logic         [      PAGE_W-1:0]                   progress_page,
    input  logic         [       LEN_W-1:0]                   progress_written,
    input  logic                                              progress_tail,
    input  logic                                              progress_error,
    input  logic                                              progress_error_tail,
    output logic         [      PAGE_W-1:0]                   next_lookup,
    input  logic         [      PAGE_W-1:0]                   next_page,
    input  logic                                              link_valid,
    input  logic         [      PAGE_W-1:0]                   link_from,
    input  logic         [      PAGE_W-1:0]                   link_to,
    input  logic                                              discard,
    input  logic                                              beat_room,
    output logic                                              busy,
    output logic                                              store_read,
    output logic         [STORE_ADDR_W-1:0]                   store_addr,
    output logic                                              issue_last,
    output logic                                              issue_error,
    output logic         [      NODE_W-1:0]                   issue_src,
    output logic         [     CLASS_W-1:0]                   issue_cls,
    output logic                                              release_valid,
    output logic         [      PAGE_W-1:0]                   release_first,
    output logic         [      PAGE_W-1:0]                   release_last,
    output logic         [PAGE_COUNT_W-1:0]                   release_count,
    output logic                                              retire_valid,
    output logic         [      DESC_W-1:0]                   retire_desc,
    output logic                                              abandon_valid,
    output logic         [      DESC_W-1:0]                   abandon_desc,
    output logic                                              dropped,
    output logic                                              dropped_fenced,
    output logic                                              lost_retired,
    output logic         [    DETAIL_W-1:0]                   detail
);

  phk_egress_ready_if ready ();
  phk_egress_retire_if retire ();
  phk_egress_lookup_if lookup ();
  phk_egress_progress_if progress ();
  phk_egress_read_if read ();

  assign ready.append = ready_append;
  assign ready.append_cls = ready_append_cls;
  assign ready.entry = ready_entry;
  assign ready_next_valid = ready.next_valid;
  assign ready_next = ready.next;

  assign retire_valid = retire.valid;
  assign retire_desc = retire.desc;

  assign lookup_desc = lookup.desc;
  assign lookup_used = lookup.used;
  assign lookup.valid = lookup_valid;
  assign lookup.first_page = lookup_first_page;
  assign lookup.last_page = lookup_last_page;
  assign lookup.written = lookup_written;
  assign lookup.complete = lookup_complete;
  assign lookup.error = lookup_error;
  assign lookup.error_tail = lookup_error_tail;
  assign lookup.pages = lookup_pages;
  assign lookup.src = lookup_src;
  assign lookup.cls = lookup_cls;

  assign progress.valid = progress_valid;
  assign progress.desc = progress_desc;
  assign progress.first_page = progress_first_page;
  assign progress.page = progress_page;
  assign progress.written = progress_written;
  assign progress.tail = progress_tail;
  assign progress.error = progress_error;
  assign progress.error_tail = progress_error_tail;

  assign read.room = beat_room;
  assign read.discard = discard;
  assign store_read = read.valid;
  assign issue_last = read.last;
  assign issue_error = read.error;
  assign issue_src = read.src;
  assign issue_cls = read.cls;

  phk_egress_reader u_reader (
      .clk           (clk),
      .rst_n         (rst_n),
      .class_weight  (class_weight),
      .c0_rate       (c0_rate),
      .c0_burst      (c0_burst),
      .port_flit     (port_flit),
      .ready         (ready),
      .lookup        (lookup),
      .lookup_lost   (lookup_lost),
      .record_first  (record_first),
      .record_last   (record_last),
      .progress      (progress),
      .next_lookup   (next_lookup),
      .next_page     (next_page),
      .link_valid    (link_valid),
      .link_from     (link_from),
      .link_to       (link_to),
      .busy          (busy),
      .read          (read),
      .store_addr    (store_addr),
      .release_valid (release_valid),
      .release_first (release_first),
      .release_last  (release_last),
      .release_count (release_count),
      .retire        (retire),
      .abandon_valid (abandon_valid),
      .abandon_desc  (abandon_desc),
      .dropped       (dropped),
      .dropped_fenced(dropped_fenced),
      .lost_retired  (lost_retired),
      .detail        (detail)
  );

endmodule
