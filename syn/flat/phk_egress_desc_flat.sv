module phk_egress_desc_flat
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter int unsigned DESCS = 80
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init_valid,
    input  logic [ DESC_W-1:0] init_desc,
    input  logic [ PAGE_W-1:0] init_pages,
    input  logic [ NODE_W-1:0] init_src,
    input  logic [CLASS_W-1:0] init_cls,
    input  logic               progress_valid,
    input  logic [ DESC_W-1:0] progress_desc,
    input  logic [ PAGE_W-1:0] progress_first_page,
    input  logic [ PAGE_W-1:0] progress_page,
    input  logic [  LEN_W-1:0] progress_written,
    input  logic               progress_tail,
    input  logic               progress_error,
    input  logic               progress_error_tail,
    input  logic               lookup_next_valid,
    input  logic [ DESC_W-1:0] lookup_next_desc,
    input  logic [ DESC_W-1:0] lookup_desc,
    input  logic               lookup_used,
    output logic               lookup_valid,
    output logic [ PAGE_W-1:0] lookup_first_page,
    output logic [ PAGE_W-1:0] lookup_last_page,
    output logic [  LEN_W-1:0] lookup_written,
    output logic               lookup_complete,
    output logic               lookup_error,
    output logic               lookup_error_tail,
    output logic [ PAGE_W-1:0] lookup_pages,
    output logic [ NODE_W-1:0] lookup_src,
    output logic [CLASS_W-1:0] lookup_cls,
    output logic [        1:0] table_corrected,
    output logic [        1:0] table_double,
    output logic [        1:0] table_lost,
    output logic [ PAGE_W-1:0] record_first,
    output logic [ PAGE_W-1:0] record_last
);

  phk_egress_init_if init ();
  phk_egress_progress_if progress ();
  phk_egress_ready_if ready ();
  phk_egress_lookup_if lookup ();

  assign init.valid = init_valid;
  assign init.desc = init_desc;
  assign init.pages = init_pages;
  assign init.src = init_src;
  assign init.cls = init_cls;

  assign ready.next_valid = lookup_next_valid;
  assign ready.next = '{desc: lookup_next_desc, default: '0};

  assign progress.valid = progress_valid;
  assign progress.desc = progress_desc;
  assign progress.first_page = progress_first_page;
  assign progress.page = progress_page;
  assign progress.written = progress_written;
  assign progress.tail = progress_tail;
  assign progress.error = progress_error;
  assign progress.error_tail = progress_error_tail;

  assign lookup.desc = lookup_desc;
  assign lookup.used = lookup_used;
  assign lookup_valid = lookup.valid;
  assign lookup_first_page = lookup.first_page;
  assign lookup_last_page = lookup.last_page;
  assign lookup_written = lookup.written;
  assign lookup_complete = lookup.complete;
  assign lookup_error = lookup.error;
  assign lookup_error_tail = lookup.error_tail;
  assign lookup_pages = lookup.pages;
  assign lookup_src = lookup.src;
  assign lookup_cls = lookup.cls;

  phk_egress_desc #(
      .DESCS(DESCS)
  ) u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init           (init),
      .progress       (progress),
      .ready          (ready),
      .lookup         (lookup),
      .table_corrected(table_corrected),
      .table_double   (table_double),
      .table_lost     (table_lost),
      .record_first   (record_first),
      .record_last    (record_last)
  );

endmodule
