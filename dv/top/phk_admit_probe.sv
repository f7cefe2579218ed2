// The tile is a compiled library, so heads on the link from the admission unit into the local
// router, and the sequenced acknowledgements that reach the unit, are passed out through DPI
// with their cycle.
module phk_admit_probe
  import phk_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic  [NODE_W-1:0] node_id,
    input logic  [TIME_W-1:0] now,
    input logic               link_valid,
    input logic  [  VC_W-1:0] link_vc,
    // verilator lint_off UNUSEDSIGNAL
    // only the head fields and birth are reported
    input flit_t              link_flit,
    // verilator lint_on UNUSEDSIGNAL
    input logic               ack_valid,
    input space_msg_t         ack_msg
);

  import "DPI-C" function void phk_admit_head_seen(
    input int unsigned node,
    input int unsigned send_time,
    input int unsigned vc,
    input int unsigned birth,
    input int unsigned src,
    input int unsigned dest,
    input int unsigned cls,
    input int unsigned seq,
    input int unsigned len,
    input int unsigned mode
  );

  import "DPI-C" function void phk_admit_ack_seen(
    input int unsigned node,
    input int unsigned seen_time,
    input int unsigned acker,
    input int unsigned cls,
    input int unsigned mode
  );

  ctrl_t   ctrl;
  header_t header;

  assign ctrl   = ctrl_t'(link_flit.ctrl_a[CTRL_W-1:0]);
  assign header = header_t'(link_flit.hdr_a[HEADER_W-1:0]);

  always @(posedge clk)
    if (rst_n && link_valid && ctrl.ftype[0])
      phk_admit_head_seen(32'(node_id), 32'(now), 32'(link_vc), 32'(link_flit.birth),
                          32'(header.src), 32'(header.dest), 32'(header.cls), 32'(header.seq),
                          32'(header.len), 32'(header.mode));

  always @(posedge clk)
    if (rst_n && ack_valid && ack_msg.kind == SPACE_ACK)
      phk_admit_ack_seen(32'(node_id), 32'(now), 32'(ack_msg.origin), 32'(ack_msg.cls), 32'(0));

endmodule

bind phk_admit phk_admit_probe u_admit_probe (
    .clk(clk),
    .rst_n(rst_n),
    .node_id(node_id),
    .now(now),
    .link_valid(to_router.valid),
    .link_vc(to_router.vc),
    .link_flit(to_router.flit),
    .ack_valid(space_in.valid),
    .ack_msg(space_in.msg)
);
