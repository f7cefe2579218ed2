module phk_fabric
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X = 4,
    parameter  int unsigned MESH_Y = 4,
    localparam int unsigned NODES  = MESH_X * MESH_Y
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic [     NODES-1:0]                s_axis_tvalid,
    output logic [     NODES-1:0]                s_axis_tready,
    input  logic [     NODES-1:0][   DATA_W-1:0] s_axis_tdata,
    input  logic [     NODES-1:0][   KEEP_W-1:0] s_axis_tkeep,
    input  logic [     NODES-1:0]                s_axis_tlast,
    input  logic [     NODES-1:0][S_TUSER_W-1:0] s_axis_tuser,
    output logic [     NODES-1:0]                m_axis_tvalid,
    input  logic [     NODES-1:0]                m_axis_tready,
    output logic [     NODES-1:0][   DATA_W-1:0] m_axis_tdata,
    output logic [     NODES-1:0][   KEEP_W-1:0] m_axis_tkeep,
    output logic [     NODES-1:0]                m_axis_tlast,
    output logic [     NODES-1:0][M_TUSER_W-1:0] m_axis_tuser,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [APB_ADDR_W-1:0]                paddr,
    input  logic [          31:0]                pwdata,
    input  logic [           3:0]                pstrb,
    output logic [          31:0]                prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    output logic                                 irq
);

  localparam int unsigned NEIGHBOURS = NUM_PORTS - 1;

  if ((MESH_X & (MESH_X - 1)) != 0 || (MESH_Y & (MESH_Y - 1)) != 0 || NODES > MAX_NODES) begin
    : gen_size_check
    $error("phk_fabric: MESH_X and MESH_Y must be powers of two with at most 64 nodes");
  end

  // link index d is router port d + 1 (east, west, north, south), and -1 marks the mesh edge
  function automatic int neighbour(int node, int direction);
    int x = node % MESH_X;
    int y = node / MESH_X;
    case (direction)
      0: return (x + 1 < MESH_X) ? node + 1 : -1;
      1: return (x > 0) ? node - 1 : -1;
      2: return (y + 1 < MESH_Y) ? node + MESH_X : -1;
      default: return (y > 0) ? node - MESH_X : -1;
    endcase
  endfunction

  function automatic int opposite(int direction);
    return direction ^ 1;
  endfunction

  // what each tile drives out, by node and link
  logic     [NODES-1:0][NEIGHBOURS-1:0]           flit_valid;
  logic     [NODES-1:0][NEIGHBOURS-1:0][VC_W-1:0] flit_vc;
  flit_t    [NODES-1:0][NEIGHBOURS-1:0]           flit_data;
  logic     [NODES-1:0][NEIGHBOURS-1:0]           credit_valid;
  logic     [NODES-1:0][NEIGHBOURS-1:0][VC_W-1:0] credit_vc;
  logic     [NODES-1:0][NEIGHBOURS-1:0]           ack_valid;
  space_msg_t [NODES-1:0][NEIGHBOURS-1:0]         ack_msg;
  logic     [NODES-1:0][NEIGHBOURS-1:0]           ack_ready;

  phk_apb_if apb ();
  phk_csr_if tiles[NODES] ();

  // Reset is registered here and again at each unit, in the tiles and for the register
  // block, so every reset net ends at a register and is timed. Every unit therefore enters
  // and leaves reset two edges after rst_n. The register block takes its second register
  // here so that it never logs a report or takes an answer from a tile still in reset.
  logic reset_q;
  logic csr_reset_q;
  logic ports_reset_q;
  logic ports_active;
  logic csr_irq;

  always_ff @(posedge clk) begin
    reset_q <= rst_n;
    csr_reset_q <= reset_q;
    ports_reset_q <= rst_n && reset_q;
  end

  // ports idle from the cycle rst_n is low until the units have left reset
  assign ports_active = rst_n && ports_reset_q;

  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign prdata = apb.prdata;
  assign pready = ports_active && apb.pready;
  assign pslverr = ports_active && apb.pslverr;
  assign irq = ports_active && csr_irq;

  phk_csr #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_csr (
      .clk  (clk),
      .rst_n(csr_reset_q),
      .apb  (apb),
      .tiles(tiles),
      .irq  (csr_irq)
  );

  for (genvar node = 0; node < NODES; node++) begin : gen_node
    logic     [NEIGHBOURS-1:0]           in_valid;
    logic     [NEIGHBOURS-1:0][VC_W-1:0] in_vc;
    flit_t    [NEIGHBOURS-1:0]           in_flit;
    logic     [NEIGHBOURS-1:0]           out_credit_valid;
    logic     [NEIGHBOURS-1:0][VC_W-1:0] out_credit_vc;
    logic     [NEIGHBOURS-1:0]           in_ack_valid;
    space_msg_t [NEIGHBOURS-1:0]         in_ack_msg;
    logic     [NEIGHBOURS-1:0]           out_ack_ready;
    logic                                tvalid;
    logic                                tready;

    for (genvar direction = 0; direction < NEIGHBOURS; direction++) begin : gen_direction
      localparam int NEIGHBOUR = neighbour(node, direction);
      localparam int FACING = opposite(direction);

      if (NEIGHBOUR >= 0) begin : gen_link
        assign in_valid[direction] = flit_valid[NEIGHBOUR][FACING];
        assign in_vc[direction] = flit_vc[NEIGHBOUR][FACING];
        assign in_flit[direction] = flit_data[NEIGHBOUR][FACING];
        assign out_credit_valid[direction] = credit_valid[NEIGHBOUR][FACING];
        assign out_credit_vc[direction] = credit_vc[NEIGHBOUR][FACING];
        assign in_ack_valid[direction] = ack_valid[NEIGHBOUR][FACING];
        assign in_ack_msg[direction] = ack_msg[NEIGHBOUR][FACING];
        assign out_ack_ready[direction] = ack_ready[NEIGHBOUR][FACING];
      end else begin : gen_edge
        assign in_valid[direction] = 1'b0;
        assign in_vc[direction] = '0;
        assign in_flit[direction] = '0;
        assign out_credit_valid[direction] = 1'b0;
        assign out_credit_vc[direction] = '0;
        assign in_ack_valid[direction] = 1'b0;
        assign in_ack_msg[direction] = '0;
        assign out_ack_ready[direction] = 1'b1;
      end
    end

    // line-card handshakes held idle through reset
    assign s_axis_tready[node] = ports_active && tready;
    assign m_axis_tvalid[node] = ports_active && tvalid;

    phk_node #(
        .MESH_X(MESH_X),
        .MESH_Y(MESH_Y)
    ) u_node (
        .clk                  (clk),
        .rst_n                (reset_q),
        .node_id              (NODE_W'(node)),
        .link_in_valid        (in_valid),
        .link_in_vc           (in_vc),
        .link_in_flit         (in_flit),
        .link_in_credit_valid (credit_valid[node]),
        .link_in_credit_vc    (credit_vc[node]),
        .link_out_valid       (flit_valid[node]),
        .link_out_vc          (flit_vc[node]),
        .link_out_flit        (flit_data[node]),
        .link_out_credit_valid(out_credit_valid),
        .link_out_credit_vc   (out_credit_vc),
        .ack_in_valid         (in_ack_valid),
        .ack_in_msg           (in_ack_msg),
        .ack_in_ready         (ack_ready[node]),
        .ack_out_valid        (ack_valid[node]),
        .ack_out_msg          (ack_msg[node]),
        .ack_out_ready        (out_ack_ready),
        .s_axis_tvalid        (s_axis_tvalid[node]),
        .s_axis_tready        (tready),
        .s_axis_tdata         (s_axis_tdata[node]),
        .s_axis_tkeep         (s_axis_tkeep[node]),
        .s_axis_tlast         (s_axis_tlast[node]),
        .s_axis_tuser         (s_axis_tuser[node]),
        .m_axis_tvalid        (tvalid),
        .m_axis_tready        (m_axis_tready[node]),
        .m_axis_tdata         (m_axis_tdata[node]),
        .m_axis_tkeep         (m_axis_tkeep[node]),
        .m_axis_tlast         (m_axis_tlast[node]),
        .m_axis_tuser         (m_axis_tuser[node]),
        .csr_cfg              (tiles[node].cfg),
        .csr_counters_clear   (tiles[node].counters_clear),
        .csr_rd_valid         (tiles[node].rd_valid),
        .csr_rd_index         (tiles[node].rd_index),
        .csr_rd_ack           (tiles[node].rd_ack),
        .csr_rd_data          (tiles[node].rd_data),
        .csr_err_seen         (tiles[node].err_seen),
        .csr_err_first        (tiles[node].err_first)
    );
  end

endmodule
