interface phk_egress_ready_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  // appends of one cycle, registered: the decided head first, then the promoted packet
  logic         [        1:0]              append;
  logic         [        1:0][CLASS_W-1:0] append_cls;
  ready_entry_t [        1:0]              entry;

  // entry the reader holds next cycle, for the descriptor read ahead
  logic                                    next_valid;
  // verilator lint_off UNUSEDSIGNAL
  // only the descriptor of the next entry is read ahead
  ready_entry_t                            next;
  // verilator lint_on UNUSEDSIGNAL

  modport decide(output append, output append_cls, output entry);

  modport reader(
      input append,
      input append_cls,
      input entry,
      output next_valid,
      output next
  );

  modport tables(input next_valid, input next);
endinterface
