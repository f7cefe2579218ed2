module phk_admit_miter
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic         [NODE_W-1:0] node_id,
    input logic         [TIME_W-1:0] now,
    input cfg_t                      cfg,
    input logic                      inject_valid,
    input inject_flit_t              inject_flit,
    input logic                      credit_valid,
    input logic         [  VC_W-1:0] credit_vc,
    input logic                      space_valid,
    input space_msg_t                space_msg,
    input logic                      space_ready
);

  // Both copies power up in the same state, zero after the proof script, and start in
  // reset. Reset is free after the first cycle, so it can also fall in mid-packet.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  phk_inject_if gold_inject ();
  phk_inject_if gate_inject ();
  phk_link_if gold_link ();
  phk_link_if gate_link ();
  phk_space_if gold_space_in ();
  phk_space_if gate_space_in ();
  phk_space_if gold_space_out ();
  phk_space_if gate_space_out ();
  phk_stat_if gold_stat ();
  phk_stat_if gate_stat ();
  logic [MAX_NODES-1:0] gold_drained;
  logic [MAX_NODES-1:0] gate_drained;

  // same inputs to both
  assign gold_inject.valid = inject_valid;
  assign gold_inject.flit = inject_flit;
  assign gate_inject.valid = inject_valid;
  assign gate_inject.flit = inject_flit;

  assign gold_link.credit_valid = credit_valid;
  assign gold_link.credit_vc = credit_vc;
  assign gate_link.credit_valid = credit_valid;
  assign gate_link.credit_vc = credit_vc;

  assign gold_space_in.valid = space_valid;
  assign gold_space_in.msg = space_msg;
  assign gate_space_in.valid = space_valid;
  assign gate_space_in.msg = space_msg;

  assign gold_space_out.ready = space_ready;
  assign gate_space_out.ready = space_ready;

  phk_admit #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .node_id  (node_id),
      .now      (now),
      .cfg      (cfg),
      .inject   (gold_inject),
      .to_router(gold_link),
      .space_in (gold_space_in),
      .space_out(gold_space_out),
      .stat     (gold_stat),
      .drained  (gold_drained)
  );

  phk_admit_gate #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .node_id  (node_id),
      .now      (now),
      .cfg      (cfg),
      .inject   (gate_inject),
      .to_router(gate_link),
      .space_in (gate_space_in),
      .space_out(gate_space_out),
      .stat     (gate_stat),
      .drained  (gate_drained)
  );

  // every output in every cycle
  always_comb begin
    assert (gold_inject.ready == gate_inject.ready);

    assert (gold_link.valid == gate_link.valid);
    assert (gold_link.vc == gate_link.vc);
    assert (gold_link.flit == gate_link.flit);

    assert (gold_space_in.ready == gate_space_in.ready);
    assert (gold_space_out.valid == gate_space_out.valid);
    assert (gold_space_out.msg == gate_space_out.msg);

    assert (gold_stat.inc == gate_stat.inc);
    assert (gold_stat.err == gate_stat.err);
    assert (gold_stat.err_seen == gate_stat.err_seen);

    assert (gold_drained == gate_drained);
  end

endmodule
