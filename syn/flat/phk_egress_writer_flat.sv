module phk_egress_writer_flat
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic           [     NUM_VCS-1:0] front_valid,
    input  landing_entry_t [     NUM_VCS-1:0] front,
    output logic                              pop_valid,
    output logic           [        VC_W-1:0] pop_vc,
    output logic           [     NUM_VCS-1:0] vc_idle,
    output logic           [     NUM_VCS-1:0] vc_lookahead,
    output logic           [     NUM_VCS-1:0] vc_leaving,
    input  logic                              admit_valid,
    input  logic           [        VC_W-1:0] admit_vc,
    input  logic           [      DESC_W-1:0] admit_desc,
    input  logic                              admit_store,
    input  logic                              abandon_valid,
    input  logic           [      DESC_W-1:0] abandon_desc,
    input  logic           [      PAGE_W-1:0] free_page,
    output logic                              alloc_valid,
    output logic                              link_valid,
    output logic           [      PAGE_W-1:0] link_from,
    input  logic                              popped_error,
    output logic                              store_write,
    output logic           [STORE_ADDR_W-1:0] store_addr,
    output logic                              progress_valid,
    output logic           [      DESC_W-1:0] progress_desc,
    output logic           [      PAGE_W-1:0] progress_first_page,
    output logic           [      PAGE_W-1:0] progress_page,
    output logic           [       LEN_W-1:0] progress_written,
    output logic                              progress_tail,
    output logic                              progress_error,
    output logic                              progress_error_tail
);

  phk_egress_heads_if heads ();
  phk_egress_admit_if admit ();
  phk_egress_progress_if progress ();

  assign heads.front_valid = front_valid;
  assign heads.front = front;

  assign admit.valid = admit_valid;
  assign admit.vc = admit_vc;
  assign admit.desc = admit_desc;
  assign admit.store = admit_store;
  assign vc_idle = admit.vc_idle;
  assign vc_lookahead = admit.vc_lookahead;
  assign vc_leaving = admit.vc_leaving;

  assign progress_valid = progress.valid;
  assign progress_desc = progress.desc;
  assign progress_first_page = progress.first_page;
  assign progress_page = progress.page;
  assign progress_written = progress.written;
  assign progress_tail = progress.tail;
  assign progress_error = progress.error;
  assign progress_error_tail = progress.error_tail;

  phk_egress_writer u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .heads        (heads),
      .admit        (admit),
      .pop_valid    (pop_valid),
      .pop_vc       (pop_vc),
      .abandon_valid(abandon_valid),
      .abandon_desc (abandon_desc),
      .free_page    (free_page),
      .alloc_valid  (alloc_valid),
      .link_valid   (link_valid),
      .link_from    (link_from),
      .popped_error (popped_error),
      .store_write  (store_write),
      .store_addr   (store_addr),
      .progress     (progress)
  );

endmodule
