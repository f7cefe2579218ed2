module phk_admit_flat
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [       NODE_W-1:0] node_id,
    input  logic         [       TIME_W-1:0] now,
    input  cfg_t                             cfg,
    input  logic                             inject_valid,
    output logic                             inject_ready,
    input  inject_flit_t                     inject_flit,
    output logic                             link_valid,
    output logic         [         VC_W-1:0] link_vc,
    output flit_t                            link_flit,
    input  logic                             link_credit_valid,
    input  logic         [         VC_W-1:0] link_credit_vc,
    input  logic                             space_in_valid,
    output logic                             space_in_ready,
    input  space_msg_t                       space_in_msg,
    output logic                             space_out_valid,
    input  logic                             space_out_ready,
    output space_msg_t                       space_out_msg,
    output stat_inc_t                        stat_inc,
    output err_evt_t                         stat_err,
    output logic         [NUM_ERR_KINDS-1:0] stat_err_seen,
    output logic         [    MAX_NODES-1:0] drained
);

  phk_inject_if inject ();
  phk_link_if to_router ();
  phk_space_if space_in ();
  phk_space_if space_out ();
  phk_stat_if stat ();

  assign inject.valid = inject_valid;
  assign inject_ready = inject.ready;
  assign inject.flit = inject_flit;

  assign link_valid = to_router.valid;
  assign link_vc = to_router.vc;
  assign link_flit = to_router.flit;
  assign to_router.credit_valid = link_credit_valid;
  assign to_router.credit_vc = link_credit_vc;

  assign space_in.valid = space_in_valid;
  assign space_in_ready = space_in.ready;
  assign space_in.msg = space_in_msg;

  assign space_out_valid = space_out.valid;
  assign space_out.ready = space_out_ready;
  assign space_out_msg = space_out.msg;

  assign stat_inc = stat.inc;
  assign stat_err = stat.err;
  assign stat_err_seen = stat.err_seen;

  phk_admit #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_admit (
      .clk      (clk),
      .rst_n    (rst_n),
      .node_id  (node_id),
      .now      (now),
      .cfg      (cfg),
      .inject   (inject),
      .to_router(to_router),
      .space_in (space_in),
      .space_out(space_out),
      .stat     (stat),
      .drained  (drained)
  );

endmodule
