module phk_csr_checker
  import phk_pkg::*;
#(
    parameter int unsigned NODES = 16
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,
    input logic                  pslverr,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  pwrite,
    input logic [          31:0] prdata,
    input logic [     NODES-1:0] read_request,
    input logic                  read_busy,
    input logic                  read_done,
    input logic [     NODES-1:0] tile_ack,
    input logic                  flow_reset_valid,
    input logic [    NODE_W-1:0] flow_reset_src,
    input logic [    NODE_W-1:0] flow_reset_dest,
    input logic [ MAX_NODES-1:0] settle_pending
);

  pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  one_read_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_request));

  request_starts_wait :
  assert property (@(posedge clk) disable iff (!rst_n) (|read_request) |-> read_busy);

  ack_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (|tile_ack) |-> read_busy);

  one_ack :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tile_ack));

  not_busy_and_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_busy && read_done));

  // reset guard
  logic flow_reset_access;
  logic flow_reset_taken;

  assign flow_reset_access = pready && pwrite && (paddr == REG_FLOW_RESET);
  assign flow_reset_taken  = flow_reset_access && !pslverr;

  refused_reset_does_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_reset_access && pslverr |=> !flow_reset_valid);

  reset_after_taken_write :
  assert property (@(posedge clk) disable iff (!rst_n) flow_reset_taken |=> flow_reset_valid);

  reset_only_after_taken_write :
  assert property (@(posedge clk) disable iff (!rst_n) !flow_reset_taken |=> !flow_reset_valid);

  reset_leaves_source_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      flow_reset_valid && (32'(flow_reset_src) < NODES) && (32'(flow_reset_dest) < NODES)
      |-> settle_pending[flow_reset_src]);

  // a read that met a reset on its way would sample the guard before the flag is set
  no_read_with_reset :
  assert property (@(posedge clk) disable iff (!rst_n) flow_reset_valid |-> read_request == '0);

  no_read_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) flow_reset_valid |=> read_request == '0);

  if (NODES < MAX_NODES) begin : gen_beyond
    pending_only_in_mesh :
    assert property (@(posedge clk) disable iff (!rst_n) settle_pending[MAX_NODES-1:NODES] == '0);
  end

  // version and fair share registers
  logic version_access;
  logic fair_access;

  assign version_access = pready && (paddr == REG_VERSION);
  assign fair_access = pready && (paddr == REG_FAIR);

  version_reads_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      version_access && !pwrite |-> !pslverr && prdata == VERSION_VALUE);

  version_refuses_write :
  assert property (@(posedge clk) disable iff (!rst_n) version_access && pwrite |-> pslverr);

  fair_reserved_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fair_access && !pwrite |-> !pslverr && prdata[31:FAIR_WINDOW+FAIR_WINDOW_W] == '0
      && prdata[FAIR_WINDOW-1:FAIR_PERIOD+FAIR_PERIOD_W] == '0);

endmodule

bind phk_csr phk_csr_checker #(
    .NODES(NODES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .paddr(apb.paddr),
    .pwrite(apb.pwrite),
    .prdata(apb.prdata),
    .read_request(read_request),
    .read_busy(read_busy),
    .read_done(read_done),
    .tile_ack(tile_ack),
    .flow_reset_valid(flow_reset_valid),
    .flow_reset_src(flow_reset_src),
    .flow_reset_dest(flow_reset_dest),
    .settle_pending(settle_pending)
);
