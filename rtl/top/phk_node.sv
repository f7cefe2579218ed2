module phk_node
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    localparam int unsigned NODES = MESH_X * MESH_Y,
    localparam int unsigned NEIGHBOURS = NUM_PORTS - 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic     [       NODE_W-1:0]           node_id,
    input  logic     [   NEIGHBOURS-1:0]           link_in_valid,
    input  logic     [   NEIGHBOURS-1:0][VC_W-1:0] link_in_vc,
    input  flit_t    [   NEIGHBOURS-1:0]           link_in_flit,
    output logic     [   NEIGHBOURS-1:0]           link_in_credit_valid,
    output logic     [   NEIGHBOURS-1:0][VC_W-1:0] link_in_credit_vc,
    output logic     [   NEIGHBOURS-1:0]           link_out_valid,
    output logic     [   NEIGHBOURS-1:0][VC_W-1:0] link_out_vc,
    output flit_t    [   NEIGHBOURS-1:0]           link_out_flit,
    input  logic     [   NEIGHBOURS-1:0]           link_out_credit_valid,
    input  logic     [   NEIGHBOURS-1:0][VC_W-1:0] link_out_credit_vc,
    input  logic     [   NEIGHBOURS-1:0]           ack_in_valid,
    input  space_msg_t [ NEIGHBOURS-1:0]           ack_in_msg,
    output logic     [   NEIGHBOURS-1:0]           ack_in_ready,
    output logic     [   NEIGHBOURS-1:0]           ack_out_valid,
    output space_msg_t [ NEIGHBOURS-1:0]           ack_out_msg,
    input  logic     [   NEIGHBOURS-1:0]           ack_out_ready,
    input  logic                                   s_axis_tvalid,
    output logic                                   s_axis_tready,
    input  logic     [       DATA_W-1:0]           s_axis_tdata,
    input  logic     [       KEEP_W-1:0]           s_axis_tkeep,
    input  logic                                   s_axis_tlast,
    input  logic     [    S_TUSER_W-1:0]           s_axis_tuser,
    output logic                                   m_axis_tvalid,
    input  logic                                   m_axis_tready,
    output logic     [       DATA_W-1:0]           m_axis_tdata,
    output logic     [       KEEP_W-1:0]           m_axis_tkeep,
    output logic                                   m_axis_tlast,
    output logic     [    M_TUSER_W-1:0]           m_axis_tuser,
    input  cfg_t                                   csr_cfg,
    input  logic                                   csr_counters_clear,
    input  logic                                   csr_rd_valid,
    input  logic     [COUNTER_IDX_W-1:0]           csr_rd_index,
    output logic                                   csr_rd_ack,
    output logic     [    COUNTER_W-1:0]           csr_rd_data,
    output logic     [NUM_ERR_KINDS-1:0]           csr_err_seen,
    output err_evt_t                               csr_err_first
);

  localparam logic [MAX_NODES-1:0] PORTS_PRESENT = (NODES >= MAX_NODES) ? '1 :
      (MAX_NODES'(1) << NODES) - 1'b1;

  cfg_t                 cfg;
  logic [   TIME_W-1:0] now;
  logic [MAX_NODES-1:0] drained;
  logic                 guard_index;
  logic                 guard_ack;
  logic [COUNTER_W-1:0] guard_data;

  phk_axis_if #(.USER_W(S_TUSER_W)) s_axis ();
  phk_axis_if #(.USER_W(M_TUSER_W)) m_axis ();
  phk_csr_if csr ();
  phk_inject_if inject ();
  phk_link_if router_in[NUM_PORTS] ();
  phk_link_if router_out[NUM_PORTS] ();
  phk_space_if ack_router_in[NUM_PORTS] ();
  phk_space_if ack_router_out[NUM_PORTS] ();
  phk_space_if admit_space ();
  phk_space_if egress_space ();
  phk_stat_if ingress_stat ();
  phk_stat_if admit_stat ();
  phk_stat_if router_stat ();
  phk_stat_if egress_stat ();

  // One reset register for the logic of the tile itself and one for each unit, whose
  // output is that unit's rst_n, so every reset net ends at a register or in a unit whose
  // own layout times it. The registers are kept apart because synthesis would otherwise
  // merge them into one register that drives the whole tile.
  logic tile_reset_q;
  logic ingress_reset_q;
  logic admit_reset_q;
  logic router_reset_q;
  logic egress_reset_q;
  logic ack_router_reset_q;
  logic stats_reset_q;
  logic guard_reset_q;

  (* keep *) always_ff @(posedge clk) tile_reset_q <= rst_n;
  (* keep *) always_ff @(posedge clk) ingress_reset_q <= rst_n;
  (* keep *) always_ff @(posedge clk) admit_reset_q <= rst_n;
  (* keep *) always_ff @(posedge clk) router_reset_q <= rst_n;
  (* keep *) always_ff @(posedge clk) egress_reset_q <= rst_n;
  (* keep *) always_ff @(posedge clk) ack_router_reset_q <= rst_n;
  (* keep *) always_ff @(posedge clk) stats_reset_q <= rst_n;
  (* keep *) always_ff @(posedge clk) guard_reset_q <= rst_n;

  // the entry register resets to the register block's reset values, so the first cycle after
  // reset already sees every port enabled
  always_ff @(posedge clk) begin
    if (!tile_reset_q) begin
      cfg.xy_only <= 1'b0;
      cfg.port_enable <= PORTS_PRESENT;
      cfg.class_weight <= {NUM_CLASSES{WEIGHT_RESET}};
      cfg.c0_rate <= C0_RATE_RESET;
      cfg.c0_burst <= C0_BURST_RESET;
      cfg.stall_limit <= STALL_LIMIT_RESET;
      cfg.gap_limit <= GAP_LIMIT_RESET;
      cfg.fair_period <= FAIR_PERIOD_RESET;
      cfg.fair_window <= FAIR_WINDOW_RESET;
      cfg.fair_on <= (FAIR_PERIOD_RESET != '0) && (FAIR_WINDOW_RESET != '0);
      cfg.flow_reset <= '0;
    end else begin
      cfg <= csr.cfg;
    end
  end

  // cycle counter for packet age
  always_ff @(posedge clk) begin
    if (!tile_reset_q) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // line-card ports and register block, flat at the tile edge for place and route
  assign s_axis.tvalid = s_axis_tvalid;
  assign s_axis.tdata = s_axis_tdata;
  assign s_axis.tkeep = s_axis_tkeep;
  assign s_axis.tlast = s_axis_tlast;
  assign s_axis.tuser = s_axis_tuser;
  assign s_axis_tready = s_axis.tready;

  assign m_axis_tvalid = m_axis.tvalid;
  assign m_axis_tdata = m_axis.tdata;
  assign m_axis_tkeep = m_axis.tkeep;
  assign m_axis_tlast = m_axis.tlast;
  assign m_axis_tuser = m_axis.tuser;
  assign m_axis.tready = m_axis_tready;

  assign csr.cfg = csr_cfg;
  assign csr.counters_clear = csr_counters_clear;
  assign csr.rd_index = csr_rd_index;
  assign csr_err_seen = csr.err_seen;
  assign csr_err_first = csr.err_first;

  // guard reads go to the reset guard, the rest to the counters
  assign guard_index = (csr_rd_index == READ_GUARD_LO) || (csr_rd_index == READ_GUARD_HI) ||
      (csr_rd_index == READ_SETTLING);
  assign csr.rd_valid = csr_rd_valid && !guard_index;
  assign csr_rd_ack = csr.rd_ack || guard_ack;
  assign csr_rd_data = csr.rd_data | guard_data;

  // neighbour links, index is port - 1
  for (genvar port = 1; port < NUM_PORTS; port++) begin : gen_neighbour
    assign router_in[port].valid = link_in_valid[port-1];
    assign router_in[port].vc = link_in_vc[port-1];
    assign router_in[port].flit = link_in_flit[port-1];
    assign link_in_credit_valid[port-1] = router_in[port].credit_valid;
    assign link_in_credit_vc[port-1] = router_in[port].credit_vc;

    assign link_out_valid[port-1] = router_out[port].valid;
    assign link_out_vc[port-1] = router_out[port].vc;
    assign link_out_flit[port-1] = router_out[port].flit;
    assign router_out[port].credit_valid = link_out_credit_valid[port-1];
    assign router_out[port].credit_vc = link_out_credit_vc[port-1];

    assign ack_router_in[port].valid = ack_in_valid[port-1];
    assign ack_router_in[port].msg = ack_in_msg[port-1];
    assign ack_in_ready[port-1] = ack_router_in[port].ready;

    assign ack_out_valid[port-1] = ack_router_out[port].valid;
    assign ack_out_msg[port-1] = ack_router_out[port].msg;
    assign ack_router_out[port].ready = ack_out_ready[port-1];
  end

  phk_ingress #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_ingress (
      .clk   (clk),
      .rst_n (ingress_reset_q),
      .node_id(node_id),
      .cfg   (cfg),
      .now   (now),
      .s_axis(s_axis),
      .inject(inject),
      .stat  (ingress_stat)
  );

  phk_admit #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_admit (
      .clk      (clk),
      .rst_n    (admit_reset_q),
      .node_id  (node_id),
      .now      (now),
      .cfg      (cfg),
      .inject   (inject),
      .to_router(router_in[PORT_LOCAL]),
      .space_in (ack_router_out[PORT_LOCAL]),
      .space_out(admit_space),
      .stat     (admit_stat),
      .drained  (drained)
  );

  phk_router #(
      .MESH_X(MESH_X)
  ) u_router (
      .clk     (clk),
      .rst_n   (router_reset_q),
      .node_id (node_id),
      .cfg     (cfg),
      .now     (now),
      .in_link (router_in),
      .out_link(router_out),
      .stat    (router_stat)
  );

  phk_egress #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_egress (
      .clk        (clk),
      .rst_n      (egress_reset_q),
      .node_id    (node_id),
      .cfg        (cfg),
      .from_router(router_out[PORT_LOCAL]),
      .m_axis     (m_axis),
      .space_out  (ack_router_in[PORT_LOCAL]),
      .space_in   (egress_space),
      .stat       (egress_stat)
  );

  phk_ack_router #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_ack_router (
      .clk     (clk),
      .rst_n   (ack_router_reset_q),
      .node_id (node_id),
      .in_port   (ack_router_in),
      .out_port  (ack_router_out),
      .from_admit(admit_space),
      .to_egress (egress_space)
  );

  phk_tile_stats u_stats (
      .clk          (clk),
      .rst_n        (stats_reset_q),
      .ingress_stat (ingress_stat),
      .admit_stat   (admit_stat),
      .router_stat  (router_stat),
      .egress_stat  (egress_stat),
      .admit_drained(drained),
      .csr          (csr)
  );

  phk_reset_guard #(
      .NODES(NODES)
  ) u_reset_guard (
      .clk        (clk),
      .rst_n      (guard_reset_q),
      .node_id    (node_id),
      .reset_valid(cfg.flow_reset.valid),
      .reset_src  (cfg.flow_reset.src),
      .reset_dest (cfg.flow_reset.dest),
      .drained    (drained[NODES-1:0]),
      .read_valid (csr_rd_valid && guard_index),
      .read_index (csr_rd_index),
      .read_ack   (guard_ack),
      .read_data  (guard_data)
  );

endmodule
