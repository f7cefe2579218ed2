module phk_egress_flat
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic      [       NODE_W-1:0] node_id,
    input  cfg_t                          cfg,
    input  logic                          in_valid,
    input  logic      [         VC_W-1:0] in_vc,
    input  flit_t                         in_flit,
    output logic                          in_credit_valid,
    output logic      [         VC_W-1:0] in_credit_vc,
    output logic                          m_axis_tvalid,
    input  logic                          m_axis_tready,
    output logic      [       DATA_W-1:0] m_axis_tdata,
    output logic      [       KEEP_W-1:0] m_axis_tkeep,
    output logic                          m_axis_tlast,
    output logic      [    M_TUSER_W-1:0] m_axis_tuser,
    output logic                          space_out_valid,
    input  logic                          space_out_ready,
    output space_msg_t                    space_out_msg,
    input  logic                          space_in_valid,
    input  space_msg_t                    space_in_msg,
    output logic                          space_in_ready,
    output stat_inc_t                     stat_inc,
    output err_evt_t                      stat_err,
    output logic      [NUM_ERR_KINDS-1:0] stat_err_seen
);

  phk_link_if from_router ();
  phk_axis_if #(.USER_W(M_TUSER_W)) m_axis ();
  phk_space_if space_out ();
  phk_space_if space_in ();
  phk_stat_if stat ();

  assign from_router.valid = in_valid;
  assign from_router.vc = in_vc;
  assign from_router.flit = in_flit;
  assign in_credit_valid = from_router.credit_valid;
  assign in_credit_vc = from_router.credit_vc;

  assign m_axis_tvalid = m_axis.tvalid;
  assign m_axis.tready = m_axis_tready;
  assign m_axis_tdata = m_axis.tdata;
  assign m_axis_tkeep = m_axis.tkeep;
  assign m_axis_tlast = m_axis.tlast;
  assign m_axis_tuser = m_axis.tuser;

  assign space_out_valid = space_out.valid;
  assign space_out.ready = space_out_ready;
  assign space_out_msg = space_out.msg;
  assign space_in.valid = space_in_valid;
  assign space_in.msg = space_in_msg;
  assign space_in_ready = space_in.ready;

  assign stat_inc = stat.inc;
  assign stat_err = stat.err;
  assign stat_err_seen = stat.err_seen;

  phk_egress #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_egress (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (node_id),
      .cfg        (cfg),
      .from_router(from_router),
      .m_axis     (m_axis),
      .space_out  (space_out),
      .space_in   (space_in),
      .stat       (stat)
  );

endmodule
