interface phk_egress_ready_if;
  import phk_pkg::*;
  import phk_egress_pkg::*;

  localparam int unsigned COUNT_W = $clog2(READY_DEPTH + 1);

  // ready queue head and its pop
  ready_entry_t               head;
  logic                       empty;
  logic                       pop;
  logic         [COUNT_W-1:0] count;

  // entry behind the head, for the descriptor read ahead
  logic                       next_valid;
  // verilator lint_off UNUSEDSIGNAL
  // only the descriptor of the next entry is read ahead
  ready_entry_t               next;
  // verilator lint_on UNUSEDSIGNAL

  modport queue(output head, output empty, input pop, output count, output next_valid, output next);

  modport reader(input head, input empty, output pop);

  modport tables(input next_valid, input next);
endinterface
