module phk_formal_sva_checker
  import phk_pkg::*;
  import phk_formal_pkg::*;
#(
    parameter  int unsigned MESH_X      = 4,
    parameter  int unsigned NODE_ID     = 5,
    parameter  int unsigned CLASSES     = 1,
    parameter  int unsigned DEPTH       = 2,
    parameter  int unsigned SEQ_BITS    = 3,
    parameter  int unsigned STALL_BOUND = 6,
    localparam int unsigned VCS         = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W  = $clog2(VCS),
    localparam int unsigned COUNT_W     = $clog2(DEPTH + 1),
    localparam int unsigned HELD_W      = $clog2(DEPTH + 2),
    localparam int unsigned INSIDE_W    = $clog2(NUM_PORTS * VCS * DEPTH + 1),
    localparam int unsigned STALL_W     = $clog2(STALL_BOUND + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic xy_only,

    input logic   [ NUM_PORTS-1:0]                 send_valid,
    input logic   [ NUM_PORTS-1:0][VC_INDEX_W-1:0] send_vc,
    input logic   [ NUM_PORTS-1:0]                 send_head,
    input logic   [ NUM_PORTS-1:0]                 send_tail,
    input route_t [ NUM_PORTS-1:0]                 send_route,
    input mode_e  [ NUM_PORTS-1:0]                 send_mode,
    input logic   [ NUM_PORTS-1:0]                 send_mark,
    input logic   [ NUM_PORTS-1:0]                 return_valid,
    input logic   [ NUM_PORTS-1:0][VC_INDEX_W-1:0] return_vc,
    input logic   [    PORT_W-1:0]                 watch_port,
    input logic   [VC_INDEX_W-1:0]                 watch_vc,

    input logic [NUM_PORTS-1:0][ VCS-1:0][COUNT_W-1:0] send_credits,
    input logic [NUM_PORTS-1:0][ VCS-1:0]              send_open,
    input logic [NUM_PORTS-1:0]                        credit_valid,
    input logic [NUM_PORTS-1:0][VC_W-1:0]              credit_vc,

    input logic   [NUM_PORTS-1:0][       VCS-1:0][HELD_W-1:0] held,
    input logic   [NUM_PORTS-1:0]                             out_valid,
    input logic   [NUM_PORTS-1:0][      VC_W-1:0]             out_vc,
    input logic   [NUM_PORTS-1:0]                             out_head,
    input logic   [NUM_PORTS-1:0]                             out_tail,
    input logic   [NUM_PORTS-1:0][    PORT_W-1:0]             out_source_port,
    input logic   [NUM_PORTS-1:0][VC_INDEX_W-1:0]             out_source_vc,
    input logic   [NUM_PORTS-1:0][  SEQ_BITS-1:0]             out_seq,
    input logic   [NUM_PORTS-1:0][    NODE_W-1:0]             out_dest,
    input mode_e  [NUM_PORTS-1:0]                             out_mode,
    input route_t [NUM_PORTS-1:0]                             out_route,

    input logic [NUM_PORTS-1:0][VCS-1:0]                 out_open,
    input logic [NUM_PORTS-1:0][VCS-1:0][    PORT_W-1:0] owner_port,
    input logic [NUM_PORTS-1:0][VCS-1:0][VC_INDEX_W-1:0] owner_vc,
    input logic [NUM_PORTS-1:0][VCS-1:0][  SEQ_BITS-1:0] owner_seq,

    input logic                 mark_sent,
    input logic                 mark_left,
    input logic [NUM_PORTS-1:0] mark_out,
    input logic [NUM_PORTS-1:0] watch_out,
    input logic [ SEQ_BITS-1:0] watch_expected,
    input logic [   SEQ_BITS:0] watch_outstanding,
    input logic                 draining,
    input logic                 drain_done,
    input logic [ INSIDE_W-1:0] held_inside,
    input logic [  STALL_W-1:0] stall_cycles
);

  localparam int unsigned HERE_X = NODE_ID % MESH_X;
  localparam int unsigned HERE_Y = NODE_ID / MESH_X;

  logic mark_single;
  logic watch_single;

  assign mark_single  = (mark_out & (mark_out - 1'b1)) == '0;
  assign watch_single = (watch_out & (watch_out - 1'b1)) == '0;

  // environment in reset
  quiet_in_reset :
  assume property (@(posedge clk) !rst_n |-> send_valid == '0 && return_valid == '0)
  else $fatal(1, "TEST FAILED: quiet_in_reset");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    logic [VC_INDEX_W-1:0] credit_index;
    logic [VC_INDEX_W-1:0] out_index;
    logic [       VCS-1:0] credit_left;

    assign credit_index = credit_vc[port][VC_INDEX_W-1:0];
    assign out_index = out_vc[port][VC_INDEX_W-1:0];

    always_comb begin
      for (int vc = 0; vc < VCS; vc++) begin
        credit_left[vc] = send_credits[port][vc] != '0;
      end
    end

    // senders
    send_needs_credit :
    assume property (@(posedge clk) send_valid[port] |-> send_credits[port][send_vc[port]] != '0)
    else $fatal(1, "TEST FAILED: send_needs_credit");

    send_framing :
    assume property (@(posedge clk)
        send_valid[port] |-> send_head[port] != send_open[port][send_vc[port]])

    else $fatal(1, "TEST FAILED: send_framing");

    // The admission unit sends a head into the local adaptive vc with one credit, right
    // behind a tail, so only the neighbour links keep that vc atomic.
    send_adaptive_atomic :
    assume property (@(posedge clk)
        send_valid[port] && send_head[port] && !send_vc[port][0] && port != int'(PORT_LOCAL) |->
        send_credits[port][send_vc[port]] == COUNT_W'(DEPTH))

    else $fatal(1, "TEST FAILED: send_adaptive_atomic");

    send_route_legal :
    assume property (@(posedge clk) send_valid[port] && send_head[port] |-> arrival_legal(
        port, send_vc[port][0], send_route[port], send_mode[port], xy_only
    ))

    else $fatal(1, "TEST FAILED: send_route_legal");

    send_mark_once :
    assume property (@(posedge clk)
        send_valid[port] && send_mark[port] |->
        watch_port == PORT_W'(port) && send_vc[port] == watch_vc && !mark_sent)

    else $fatal(1, "TEST FAILED: send_mark_once");

    send_drain_tail :
    assume property (@(posedge clk)
        draining && send_valid[port] |-> !send_head[port] && send_tail[port])

    else $fatal(1, "TEST FAILED: send_drain_tail");

    send_drain_progress :
    assume property (@(posedge clk)
        draining && (send_open[port] & credit_left) != '0 |-> send_valid[port])

    else $fatal(1, "TEST FAILED: send_drain_progress");

    // receivers
    return_needs_flit :
    assume property (@(posedge clk) return_valid[port] |-> held[port][return_vc[port]] != '0)
    else $fatal(1, "TEST FAILED: return_needs_flit");

    return_drain_progress :
    assume property (@(posedge clk) draining && held[port] != '0 |-> return_valid[port])

    else $fatal(1, "TEST FAILED: return_drain_progress");

    // credits back to the senders never exceed DEPTH
    credit_returned_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_valid[port] |->
        credit_vc[port] < VC_W'(VCS) && send_credits[port][credit_index] != COUNT_W'(DEPTH))
    else $fatal(1, "TEST FAILED: credit_returned_once");

    // router as a sender on its own output links
    send_within_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[port] |-> out_vc[port] < VC_W'(VCS) && held[port][out_index] < HELD_W'(DEPTH))
    else $fatal(1, "TEST FAILED: send_within_credit");

    adaptive_head_atomic :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[port] && out_head[port] && !out_index[0] |-> held[port][out_index] == '0)

    else $fatal(1, "TEST FAILED: adaptive_head_atomic");

    head_opens_free_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[port] |-> out_head[port] != out_open[port][out_index])

    else $fatal(1, "TEST FAILED: head_opens_free_vc");

    packet_not_interleaved :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[port] && !out_head[port] |->
        out_source_port[port] == owner_port[port][out_index] &&
        out_source_vc[port] == owner_vc[port][out_index] &&
        out_seq[port] == owner_seq[port][out_index] + 1'b1)

    else $fatal(1, "TEST FAILED: packet_not_interleaved");

    head_port_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[port] && out_head[port] |->
        port_allowed(
        port,
        out_index[0],
        route_from(
            out_dest[port], MESH_X, HERE_X, HERE_Y
        ),
        out_mode[port],
        xy_only
    ))

    else $fatal(1, "TEST FAILED: head_port_legal");

    lookahead_route :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[port] && out_head[port] |->
        out_route[port] == route_after(
        port, out_dest[port], MESH_X, HERE_X, HERE_Y
    ))

    else $fatal(1, "TEST FAILED: lookahead_route");

    // tagged flit leaves once, on one link
    tag_leaves_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        mark_out[port] |-> mark_sent && !mark_left && mark_single)
    else $fatal(1, "TEST FAILED: tag_leaves_once");

    // watched input vc leaves in order
    watch_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        watch_out[port] |-> out_seq[port] == watch_expected && watch_single)
    else $fatal(1, "TEST FAILED: watch_in_order");
  end

  tag_delivered :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> mark_sent == mark_left)

  else $fatal(1, "TEST FAILED: tag_delivered");

  watch_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) !watch_outstanding[SEQ_BITS])

  else $fatal(1, "TEST FAILED: watch_bounded");

  watch_drained :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> watch_outstanding == '0)

  else $fatal(1, "TEST FAILED: watch_drained");

  // a flit left alone in a vc shows up here, because nothing else leaves to reset the count
  drain_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      draining && held_inside != '0 |-> stall_cycles != STALL_W'(STALL_BOUND))
  else $fatal(1, "TEST FAILED: drain_progress");

endmodule
