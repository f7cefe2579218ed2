module phk_tile_stats_checker
  import phk_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rd_valid,
    input logic                          rd_ack,
    input logic      [NUM_ERR_KINDS-1:0] err_seen,
    input logic                          first_valid,
    input err_kind_e                     first_kind,
    input logic      [NUM_ERR_KINDS-1:0] unit_seen [4],
    input logic                          unit_valid[4],
    input err_kind_e                     unit_kind [4]
);

  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ##2 rd_ack);

  // both cycles before out of reset, because a reset of one edge leaves $past with the
  // request from before it
  answer_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_ack && $past(rst_n) && $past(rst_n, 2) |-> $past(rd_valid, 2));

  first_matches_seen :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid == (|err_seen));

  // a fence event may go ahead of every kind of its cycle
  function automatic logic [NUM_ERR_KINDS-1:0] below(err_kind_e kind);
    return (kind == ERR_FLOW_FENCED) ? '0 : (NUM_ERR_KINDS'(1) << kind) - 1'b1;
  endfunction

  first_is_lowest_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_valid |-> (err_seen & below(first_kind)) == '0);

  first_kind_seen :
  assert property (@(posedge clk) disable iff (!rst_n) first_valid |-> err_seen[first_kind]);

  // each unit reports every kind it found and its lowest kind as the event
  for (genvar unit = 0; unit < 4; unit++) begin : gen_unit
    unit_event_matches_seen :
    assert property (@(posedge clk) disable iff (!rst_n) unit_valid[unit] == (|unit_seen[unit]));

    unit_event_is_lowest_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        unit_valid[unit] |-> unit_seen[unit][unit_kind[unit]] &&
        ((unit_seen[unit] & below(unit_kind[unit])) == '0));
  end

endmodule

bind phk_tile_stats phk_tile_stats_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(csr.rd_valid),
    .rd_ack(csr.rd_ack),
    .err_seen(csr.err_seen),
    .first_valid(csr.err_first.valid),
    .first_kind(csr.err_first.kind),
    .unit_seen('{ingress_stat.err_seen, admit_stat.err_seen, router_stat.err_seen,
                 egress_stat.err_seen}),
    .unit_valid('{ingress_stat.err.valid, admit_stat.err.valid, router_stat.err.valid,
                  egress_stat.err.valid}),
    .unit_kind('{ingress_stat.err.kind, admit_stat.err.kind, router_stat.err.kind,
                 egress_stat.err.kind})
);
