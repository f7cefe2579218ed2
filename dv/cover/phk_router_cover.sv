module phk_router_cover
  import phk_pkg::*;
#(
    parameter  int unsigned DEPTH    = 16,
    localparam int unsigned LINK_VCS = 1 << VC_W,
    localparam int unsigned COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic            clk,
    input logic            rst_n,
    input logic            valid,
    input logic [VC_W-1:0] vc,
    input ctrl_t           ctrl_a,
    input ctrl_t           ctrl_b,
    input logic            credit_valid,
    input logic [VC_W-1:0] credit_vc
);

  logic                             head;
  logic                             tail;
  logic                             tail_before;
  logic [    VC_W-1:0]              tail_vc;
  logic [LINK_VCS-1:0][COUNT_W-1:0] outstanding;

  // flit type from the data bits of both copies, which agree on a flit without errors
  assign head = valid && ctrl_a.ftype == ctrl_b.ftype && ctrl_a.ftype[0];
  assign tail = valid && ctrl_a.ftype == ctrl_b.ftype && ctrl_a.ftype[1];

  // flits not yet credited back, per vc
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_before <= 1'b0;
      tail_vc <= '0;
      outstanding <= '0;
    end else begin
      tail_before <= tail;
      tail_vc <= vc;
      for (int index = 0; index < LINK_VCS; index++) begin
        outstanding[index] <= outstanding[index] + COUNT_W'(valid && vc == VC_W'(index)) -
            COUNT_W'(credit_valid && credit_vc == VC_W'(index));
      end
    end
  end

  // local link rule, a head needs one credit and can follow the tail at once
  local_head_follows_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      head && !vc[0] && tail_before && tail_vc == vc && outstanding[vc] != '0);

endmodule

bind phk_router phk_router_cover #(
    .DEPTH(DEPTH)
) u_router_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (in_link[phk_pkg::PORT_LOCAL].valid),
    .vc          (in_link[phk_pkg::PORT_LOCAL].vc),
    .ctrl_a      (in_link[phk_pkg::PORT_LOCAL].flit.ctrl_a[phk_pkg::CTRL_W-1:0]),
    .ctrl_b      (in_link[phk_pkg::PORT_LOCAL].flit.ctrl_b[phk_pkg::CTRL_W-1:0]),
    .credit_valid(in_link[phk_pkg::PORT_LOCAL].credit_valid),
    .credit_vc   (in_link[phk_pkg::PORT_LOCAL].credit_vc)
);
