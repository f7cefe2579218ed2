interface phk_egress_progress_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // the writer's word for the descriptor of the flit it stored
  logic              valid;
  logic [DESC_W-1:0] desc;
  logic [PAGE_W-1:0] first_page;
  logic [PAGE_W-1:0] page;
  logic [ LEN_W-1:0] written;
  logic              tail;
  logic              error;
  logic              error_tail;

  modport tx(
      output valid,
      output desc,
      output first_page,
      output page,
      output written,
      output tail,
      output error,
      output error_tail
  );

  modport rx(
      input valid,
      input desc,
      input first_page,
      input page,
      input written,
      input tail,
      input error,
      input error_tail
  );
endinterface
