module phk_router_flat
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X  = 8,
    parameter int unsigned CLASSES = NUM_CLASSES,
    parameter int unsigned DEPTH   = VC_DEPTH
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic      [       NODE_W-1:0]           node_id,
    input  cfg_t                                    cfg,
    input  logic      [       TIME_W-1:0]           now,
    input  logic      [    NUM_PORTS-1:0]           in_valid,
    input  logic      [    NUM_PORTS-1:0][VC_W-1:0] in_vc,
    input  flit_t     [    NUM_PORTS-1:0]           in_flit,
    output logic      [    NUM_PORTS-1:0]           in_credit_valid,
    output logic      [    NUM_PORTS-1:0][VC_W-1:0] in_credit_vc,
    output logic      [    NUM_PORTS-1:0]           out_valid,
    output logic      [    NUM_PORTS-1:0][VC_W-1:0] out_vc,
    output flit_t     [    NUM_PORTS-1:0]           out_flit,
    input  logic      [    NUM_PORTS-1:0]           out_credit_valid,
    input  logic      [    NUM_PORTS-1:0][VC_W-1:0] out_credit_vc,
    output stat_inc_t                               stat_inc,
    output err_evt_t                                stat_err,
    output logic      [NUM_ERR_KINDS-1:0]           stat_err_seen
);

  phk_link_if in_link[NUM_PORTS] ();
  phk_link_if out_link[NUM_PORTS] ();
  phk_stat_if stat ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign in_link[port].valid = in_valid[port];
    assign in_link[port].vc = in_vc[port];
    assign in_link[port].flit = in_flit[port];
    assign in_credit_valid[port] = in_link[port].credit_valid;
    assign in_credit_vc[port] = in_link[port].credit_vc;

    assign out_valid[port] = out_link[port].valid;
    assign out_vc[port] = out_link[port].vc;
    assign out_flit[port] = out_link[port].flit;
    assign out_link[port].credit_valid = out_credit_valid[port];
    assign out_link[port].credit_vc = out_credit_vc[port];
  end

  assign stat_inc = stat.inc;
  assign stat_err = stat.err;
  assign stat_err_seen = stat.err_seen;

  phk_router #(
      .MESH_X (MESH_X),
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_router (
      .clk     (clk),
      .rst_n   (rst_n),
      .node_id (node_id),
      .cfg     (cfg),
      .now     (now),
      .in_link (in_link),
      .out_link(out_link),
      .stat    (stat)
  );

endmodule
