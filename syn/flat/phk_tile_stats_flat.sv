module phk_tile_stats_flat
  import phk_pkg::*;
#(
    localparam int unsigned UNITS = 4
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  stat_inc_t [        UNITS-1:0]                    unit_inc,
    input  err_evt_t  [        UNITS-1:0]                    unit_err,
    input  logic      [        UNITS-1:0][NUM_ERR_KINDS-1:0] unit_err_seen,
    input  logic      [    MAX_NODES-1:0]                    admit_drained,
    input  logic                                             csr_counters_clear,
    input  logic                                             csr_rd_valid,
    input  logic      [COUNTER_IDX_W-1:0]                    csr_rd_index,
    output logic                                             csr_rd_ack,
    output logic      [    COUNTER_W-1:0]                    csr_rd_data,
    output logic      [NUM_ERR_KINDS-1:0]                    csr_err_seen,
    output err_evt_t                                         csr_err_first
);

  phk_stat_if ingress_stat ();
  phk_stat_if admit_stat ();
  phk_stat_if router_stat ();
  phk_stat_if egress_stat ();
  phk_csr_if csr ();

  // unit order as in the tile: ingress, admission, router, egress
  assign ingress_stat.inc = unit_inc[0];
  assign ingress_stat.err = unit_err[0];
  assign ingress_stat.err_seen = unit_err_seen[0];
  assign admit_stat.inc = unit_inc[1];
  assign admit_stat.err = unit_err[1];
  assign admit_stat.err_seen = unit_err_seen[1];
  assign router_stat.inc = unit_inc[2];
  assign router_stat.err = unit_err[2];
  assign router_stat.err_seen = unit_err_seen[2];
  assign egress_stat.inc = unit_inc[3];
  assign egress_stat.err = unit_err[3];
  assign egress_stat.err_seen = unit_err_seen[3];

  assign csr.counters_clear = csr_counters_clear;
  assign csr.rd_valid = csr_rd_valid;
  assign csr.rd_index = csr_rd_index;
  assign csr_rd_ack = csr.rd_ack;
  assign csr_rd_data = csr.rd_data;
  assign csr_err_seen = csr.err_seen;
  assign csr_err_first = csr.err_first;

  phk_tile_stats u_stats (
      .clk          (clk),
      .rst_n        (rst_n),
      .ingress_stat (ingress_stat),
      .admit_stat   (admit_stat),
      .router_stat  (router_stat),
      .egress_stat  (egress_stat),
      .admit_drained(admit_drained),
      .csr          (csr)
  );

endmodule
