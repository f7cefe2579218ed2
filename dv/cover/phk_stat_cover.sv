module phk_stat_cover
  import phk_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic [NUM_ERR_KINDS-1:0] err_seen
);

  // every error kind reported by some unit, and two kinds from one unit in one cycle
  several_kinds :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(err_seen) > 1);

  ecc_single :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_ECC_SINGLE]);

  dest_range :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_DEST_RANGE]);

  dest_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_DEST_DISABLED]);

  class_range :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_CLASS_RANGE]);

  len_range :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_LEN_RANGE]);

  short_frame :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_SHORT_FRAME]);

  long_frame :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_LONG_FRAME]);

  keep_hole :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_KEEP_HOLE]);

  gap :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_GAP]);

  ecc_double :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_ECC_DOUBLE]);

  hdr_copy :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_HDR_COPY]);

  error_delivery :
  cover property (@(posedge clk) disable iff (!rst_n)
      err_seen[ERR_ERROR_DELIVERY]);

  egress_drop :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_EGRESS_DROP]);

  stall :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_STALL]);

  port_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_PORT_DISABLED]);

  protocol :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_PROTOCOL]);

  flow_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) err_seen[ERR_FLOW_FENCED]);

endmodule

bind phk_ingress phk_stat_cover u_ingress_stat_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_seen(stat.err_seen)
);

bind phk_admit phk_stat_cover u_admit_stat_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_seen(stat.err_seen)
);

bind phk_router phk_stat_cover u_router_stat_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_seen(stat.err_seen)
);

bind phk_egress phk_stat_cover u_egress_stat_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .err_seen(stat.err_seen)
);
