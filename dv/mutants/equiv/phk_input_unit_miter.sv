module phk_input_unit_miter
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = 1,
    parameter  int unsigned DEPTH      = 4,
    localparam int unsigned VC_INDEX_W = $clog2(2 * CLASSES)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [    TIME_W-1:0] now,
    input logic                  link_valid,
    input logic [      VC_W-1:0] link_vc,
    input flit_t                 link_flit,
    input logic                  first_valid,
    input logic [VC_INDEX_W-1:0] first_vc,
    input logic [    PORT_W-1:0] first_port,
    input logic                  first_escape,
    input logic                  second_valid,
    input logic [VC_INDEX_W-1:0] second_vc,
    input logic [    PORT_W-1:0] second_port,
    input logic                  second_escape
);

  // Both copies power up in the same state, zero after the proof script, and start in
  // reset. Reset is free after the first cycle, so it can also fall in mid-traffic.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  phk_link_if gold_link ();
  phk_link_if gate_link ();
  phk_router_front_if #(.CLASSES(CLASSES)) gold_front ();
  phk_router_front_if #(.CLASSES(CLASSES)) gate_front ();
  phk_router_grant_if #(.CLASSES(CLASSES)) gold_grant ();
  phk_router_grant_if #(.CLASSES(CLASSES)) gate_grant ();
  phk_router_read_if #(.CLASSES(CLASSES)) gold_read ();
  phk_router_read_if #(.CLASSES(CLASSES)) gate_read ();
  phk_router_ecc_if #(.CLASSES(CLASSES)) gold_ecc ();
  phk_router_ecc_if #(.CLASSES(CLASSES)) gate_ecc ();

  // same inputs to both
  assign gold_link.valid = link_valid;
  assign gold_link.vc = link_vc;
  assign gold_link.flit = link_flit;
  assign gate_link.valid = link_valid;
  assign gate_link.vc = link_vc;
  assign gate_link.flit = link_flit;

  assign gold_grant.first_valid = first_valid;
  assign gold_grant.first_vc = first_vc;
  assign gold_grant.first_port = first_port;
  assign gold_grant.first_escape = first_escape;
  assign gold_grant.second_valid = second_valid;
  assign gold_grant.second_vc = second_vc;
  assign gold_grant.second_port = second_port;
  assign gold_grant.second_escape = second_escape;
  assign gate_grant.first_valid = first_valid;
  assign gate_grant.first_vc = first_vc;
  assign gate_grant.first_port = first_port;
  assign gate_grant.first_escape = first_escape;
  assign gate_grant.second_valid = second_valid;
  assign gate_grant.second_vc = second_vc;
  assign gate_grant.second_port = second_port;
  assign gate_grant.second_escape = second_escape;

  phk_input_unit #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_gold (
      .clk    (clk),
      .rst_n  (rst_n),
      .now    (now),
      .in_link(gold_link),
      .front  (gold_front),
      .grant  (gold_grant),
      .read   (gold_read),
      .ecc    (gold_ecc)
  );

  phk_input_unit_gate #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_gate (
      .clk    (clk),
      .rst_n  (rst_n),
      .now    (now),
      .in_link(gate_link),
      .front  (gate_front),
      .grant  (gate_grant),
      .read   (gate_read),
      .ecc    (gate_ecc)
  );

  // every output in every cycle
  always_comb begin
    assert (gold_link.credit_valid == gate_link.credit_valid);
    assert (gold_link.credit_vc == gate_link.credit_vc);

    assert (gold_front.valid == gate_front.valid);
    assert (gold_front.head == gate_front.head);
    assert (gold_front.tail == gate_front.tail);
    assert (gold_front.route == gate_front.route);
    assert (gold_front.ordered == gate_front.ordered);
    assert (gold_front.level == gate_front.level);
    assert (gold_front.active == gate_front.active);
    assert (gold_front.alloc_port == gate_front.alloc_port);
    assert (gold_front.alloc_escape == gate_front.alloc_escape);

    assert (gold_read.valid == gate_read.valid);
    assert (gold_read.port == gate_read.port);
    assert (gold_read.out_vc == gate_read.out_vc);
    assert (gold_read.head == gate_read.head);
    assert (gold_read.top == gate_read.top);
    assert (gold_read.vc == gate_read.vc);
    assert (gold_read.flit == gate_read.flit);

    assert (gold_ecc.arrival_corrected == gate_ecc.arrival_corrected);
    assert (gold_ecc.arrival_uncorrected == gate_ecc.arrival_uncorrected);
    assert (gold_ecc.arrival_repaired == gate_ecc.arrival_repaired);
    assert (gold_ecc.arrival_vc == gate_ecc.arrival_vc);
    assert (gold_ecc.side_corrected == gate_ecc.side_corrected);
    assert (gold_ecc.side_uncorrected == gate_ecc.side_uncorrected);
    assert (gold_ecc.side_repaired == gate_ecc.side_repaired);
    assert (gold_ecc.side_vc == gate_ecc.side_vc);
  end

endmodule
