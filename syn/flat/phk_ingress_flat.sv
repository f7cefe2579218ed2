module phk_ingress_flat
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [       NODE_W-1:0] node_id,
    input  cfg_t                             cfg,
    input  logic         [       TIME_W-1:0] now,
    input  logic                             s_axis_tvalid,
    output logic                             s_axis_tready,
    input  logic         [       DATA_W-1:0] s_axis_tdata,
    input  logic         [       KEEP_W-1:0] s_axis_tkeep,
    input  logic                             s_axis_tlast,
    input  logic         [    S_TUSER_W-1:0] s_axis_tuser,
    output logic                             inject_valid,
    input  logic                             inject_ready,
    output inject_flit_t                     inject_flit,
    output stat_inc_t                        stat_inc,
    output err_evt_t                         stat_err,
    output logic         [NUM_ERR_KINDS-1:0] stat_err_seen
);

  phk_axis_if #(.USER_W(S_TUSER_W)) s_axis ();
  phk_inject_if inject ();
  phk_stat_if stat ();

  assign s_axis.tvalid = s_axis_tvalid;
  assign s_axis_tready = s_axis.tready;
  assign s_axis.tdata = s_axis_tdata;
  assign s_axis.tkeep = s_axis_tkeep;
  assign s_axis.tlast = s_axis_tlast;
  assign s_axis.tuser = s_axis_tuser;

  assign inject_valid = inject.valid;
  assign inject.ready = inject_ready;
  assign inject_flit = inject.flit;

  assign stat_inc = stat.inc;
  assign stat_err = stat.err;
  assign stat_err_seen = stat.err_seen;

  phk_ingress #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_ingress (
      .clk    (clk),
      .rst_n  (rst_n),
      .node_id(node_id),
      .cfg    (cfg),
      .now    (now),
      .s_axis (s_axis),
      .inject (inject),
      .stat   (stat)
  );

endmodule
