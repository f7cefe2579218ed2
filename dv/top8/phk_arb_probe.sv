`default_nettype none

module phk_arb_probe
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS)
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [   NODE_W-1:0]                                node_id,
    input logic [NUM_PORTS-1:0][       VCS-1:0]                front_valid,
    input logic [NUM_PORTS-1:0][       VCS-1:0]                front_head,
    input logic [NUM_PORTS-1:0][       VCS-1:0]                active,
    input logic [NUM_PORTS-1:0][       VCS-1:0][    AGE_W-1:0] level,
    input logic [NUM_PORTS-1:0][       VCS-1:0][NUM_PORTS-1:0] first_request,
    input logic [NUM_PORTS-1:0][       VCS-1:0][NUM_PORTS-1:0] second_request,
    input logic [NUM_PORTS-1:0][ NUM_PORTS-1:0][      VCS-1:0] first_grant,
    input logic [NUM_PORTS-1:0][ NUM_PORTS-1:0][      VCS-1:0] second_grant,
    input logic [NUM_PORTS-1:0]                                first_valid,
    input logic [NUM_PORTS-1:0][    PORT_W-1:0]                first_port,
    input logic [NUM_PORTS-1:0][VC_INDEX_W-1:0]                first_vc,
    input logic [NUM_PORTS-1:0]                                second_valid,
    input logic [NUM_PORTS-1:0][    PORT_W-1:0]                second_port,
    input logic [NUM_PORTS-1:0][VC_INDEX_W-1:0]                second_vc
);

  // counter order, kept in step with phk_arb_probe.cpp
  localparam int unsigned WON_ALONE = 0;
  localparam int unsigned WON_OLDER = 1;
  localparam int unsigned WON_TIE = 2;
  localparam int unsigned LOST_OLDER = 3;
  localparam int unsigned LOST_TIE = 4;
  localparam int unsigned LOST_YOUNGER = 5;
  localparam int unsigned LOST_CLASS = 6;
  localparam int unsigned HEAD_WON = 7;
  localparam int unsigned HEAD_LOST_OLDER = 8;
  localparam int unsigned HEAD_LOST_TIE = 9;
  localparam int unsigned ACCEPT_LOST = 10;
  localparam int unsigned SENT = 11;
  localparam int unsigned HEAD_WAIT = 12;
  localparam int unsigned BODY_WAIT = 13;
  localparam int unsigned HEAD_SENT = 14;
  localparam int unsigned COUNTERS = 15;

  typedef logic [NUM_PORTS-1:0][COUNTERS-1:0][7:0] counts_t;

  // The tile is a compiled library that the testbench cannot reach by name, so the counts
  // leave through DPI and the testbench prints them.
  import "DPI-C" function void phk_arb_probe_add(
    input int unsigned node,
    input bit [$bits(counts_t)-1:0] value
  );

  function automatic void contest(
      inout counts_t counts, input logic [NUM_PORTS-1:0][VCS-1:0][NUM_PORTS-1:0] request,
      input logic [NUM_PORTS-1:0][NUM_PORTS-1:0][VCS-1:0] grant, input logic [NUM_PORTS-1:0] valid,
      input logic [NUM_PORTS-1:0][PORT_W-1:0] port_taken);
    for (int out = 0; out < NUM_PORTS; out++) begin
      int winner;
      int winner_vc;
      int rivals;
      bit older_seen;
      bit tie_seen;
      winner = -1;
      winner_vc = 0;
      rivals = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < VCS; vc++) begin
          if (grant[out][port][vc]) begin
            winner = port;
            winner_vc = vc;
          end
        end
      end
      if (winner < 0) continue;

      // each other input port against the winner, by its oldest flit of the same class
      older_seen = 0;
      tie_seen   = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        int best;
        bit any;
        if (port == winner) continue;
        any  = 0;
        best = -1;
        for (int vc = 0; vc < VCS; vc++) begin
          if (!request[port][vc][out]) continue;
          any = 1;
          if (vc / 2 == winner_vc / 2 && (best < 0 || level[port][vc] > level[port][best]))
            best = vc;
        end
        if (!any) continue;
        rivals++;
        if (best < 0) begin
          counts[port][LOST_CLASS]++;
        end else if (level[winner][winner_vc] > level[port][best]) begin
          counts[port][LOST_OLDER]++;
          older_seen = 1;
          if (front_head[port][best] && !active[port][best]) counts[port][HEAD_LOST_OLDER]++;
        end else if (level[winner][winner_vc] == level[port][best]) begin
          counts[port][LOST_TIE]++;
          tie_seen = 1;
          if (front_head[port][best] && !active[port][best]) counts[port][HEAD_LOST_TIE]++;
        end else begin
          counts[port][LOST_YOUNGER]++;
        end
      end

      if (rivals == 0) counts[winner][WON_ALONE]++;
      else if (tie_seen) counts[winner][WON_TIE]++;
      else if (older_seen) counts[winner][WON_OLDER]++;
      if (rivals != 0 && front_head[winner][winner_vc] && !active[winner][winner_vc])
        counts[winner][HEAD_WON]++;
      if (!(valid[winner] && int'(port_taken[winner]) == out)) counts[winner][ACCEPT_LOST]++;
    end
    for (int port = 0; port < NUM_PORTS; port++) if (valid[port]) counts[port][SENT]++;
  endfunction

  // flits at a vc front that request no output in the first iteration
  function automatic void waiting(inout counts_t counts);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (!front_valid[port][vc] || first_request[port][vc] != '0) continue;
        if (front_head[port][vc] && !active[port][vc]) counts[port][HEAD_WAIT]++;
        else counts[port][BODY_WAIT]++;
      end
    end
  endfunction

  always @(posedge clk) begin
    counts_t counts;
    if (rst_n) begin
      counts = '0;
      contest(counts, first_request, first_grant, first_valid, first_port);
      contest(counts, second_request, second_grant, second_valid, second_port);
      waiting(counts);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (first_valid[port] && front_head[port][first_vc[port]] && !active[port][first_vc[port]])
          counts[port][HEAD_SENT]++;
        if (second_valid[port] && front_head[port][second_vc[port]] && !active[port][second_vc[port]])
          counts[port][HEAD_SENT]++;
      end
      if (counts != '0) phk_arb_probe_add(32'(node_id), counts);
    end
  end

endmodule

bind phk_router phk_arb_probe #(
    .CLASSES(CLASSES)
) u_arb_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .node_id       (node_id),
    .front_valid   ({front[4].valid, front[3].valid, front[2].valid, front[1].valid, front[0].valid}),
    .front_head    (front_head),
    .active        ({front[4].active, front[3].active, front[2].active, front[1].active,
                     front[0].active}),
    .level         ({front[4].level, front[3].level, front[2].level, front[1].level, front[0].level}),
    .first_request (requests.request),
    .second_request(u_switch_alloc.second_request),
    .first_grant   (u_switch_alloc.first_grant),
    .second_grant  (u_switch_alloc.second_grant),
    .first_valid   (first_valid),
    .first_port    (first_port),
    .first_vc      (first_vc),
    .second_valid  (second_valid),
    .second_port   (second_port),
    .second_vc     (second_vc)
);

`default_nettype wire
