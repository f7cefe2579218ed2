interface phk_egress_lookup_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // descriptor at the head of the ready queue, and whether the reader takes it
  logic [ DESC_W-1:0] desc;
  logic               used;

  // its table words, valid once read or forwarded
  logic               valid;
  logic [ PAGE_W-1:0] first_page;
  logic [ PAGE_W-1:0] last_page;
  logic [  LEN_W-1:0] written;
  logic               complete;
  logic               error;
  logic               error_tail;
  // verilator lint_off UNUSEDSIGNAL
  // the acknowledgement takes its pages from the decision unit, so only the checker reads these
  logic [ PAGE_W-1:0] pages;
  // verilator lint_on UNUSEDSIGNAL
  logic [ NODE_W-1:0] src;
  logic [CLASS_W-1:0] cls;

  modport reader(
      output desc,
      output used,
      input valid,
      input first_page,
      input last_page,
      input written,
      input complete,
      input error,
      input error_tail,
      input pages,
      input src,
      input cls
  );

  modport tables(
      input desc,
      input used,
      output valid,
      output first_page,
      output last_page,
      output written,
      output complete,
      output error,
      output error_tail,
      output pages,
      output src,
      output cls
  );
endinterface
