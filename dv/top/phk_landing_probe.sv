// The tile is a compiled library, so heads landing at each egress are passed out through DPI.
module phk_landing_probe
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           flit_valid,
    input logic           flit_head,
    // verilator lint_off UNUSEDSIGNAL
    // the control word and page count are not reported
    input landing_entry_t arrival
    // verilator lint_on UNUSEDSIGNAL
);

  import "DPI-C" function void phk_landing_seen(
    input int unsigned node,
    input int unsigned src,
    input int unsigned cls,
    input int unsigned seq,
    input int unsigned mode
  );

  always @(posedge clk)
    if (rst_n && flit_valid && flit_head)
      phk_landing_seen(32'(arrival.hdr.dest), 32'(arrival.hdr.src), 32'(arrival.hdr.cls),
                       32'(arrival.hdr.seq), 32'(arrival.hdr.mode));

endmodule

// The landing unit raises arrival_head only for a head that finds its VC empty, because
// that head is a bypass candidate. Every head on the link is taken here instead.
bind phk_egress_landing phk_landing_probe u_landing_probe (
    .clk(clk),
    .rst_n(rst_n),
    .flit_valid(from_router.valid),
    .flit_head(is_head),
    .arrival(arrival)
);
