module phk_fabric_checker
  import phk_pkg::*;
#(
    parameter int unsigned NODES = 16
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [NODES-1:0]                s_axis_tready,
    input logic [NODES-1:0]                m_axis_tvalid,
    input logic [NODES-1:0]                m_axis_tready,
    input logic [NODES-1:0][   DATA_W-1:0] m_axis_tdata,
    input logic [NODES-1:0][   KEEP_W-1:0] m_axis_tkeep,
    input logic [NODES-1:0]                m_axis_tlast,
    input logic [NODES-1:0][M_TUSER_W-1:0] m_axis_tuser,
    input logic                            pready,
    input logic                            pslverr,
    input logic                            irq
);

  // The units leave reset two edges after rst_n, through the reset registers of the fabric
  // and of each tile, and no port moves until they have.
  localparam int unsigned RESET_STAGES = 2;

  logic [RESET_STAGES-1:0] rst_n_seen;

  always_ff @(posedge clk) rst_n_seen <= {rst_n_seen[RESET_STAGES-2:0], rst_n};

  no_transfer_in_reset :
  assert property (@(posedge clk)
      !rst_n || (rst_n_seen != '1) |-> (s_axis_tready == '0) && (m_axis_tvalid == '0) &&
      !pready && !pslverr && !irq);

  for (genvar port = 0; port < NODES; port++) begin : gen_port
    egress_beat_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_axis_tvalid[port] && !m_axis_tready[port] |=> m_axis_tvalid[port] &&
        $stable(
        m_axis_tdata[port]
    ) && $stable(
        m_axis_tkeep[port]
    ) && $stable(
        m_axis_tlast[port]
    ) && $stable(
        m_axis_tuser[port]
    ));
  end

endmodule

bind phk_fabric phk_fabric_checker #(
    .NODES(NODES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq)
);
