module tb_top8 #(
    parameter int MESH_X = 8,
    parameter int MESH_Y = 8
);

  import "DPI-C" function void phk_arb_probe_clear();
  import "DPI-C" function void phk_arb_probe_report(
    input string label,
    input int mesh_x,
    input int mesh_y
  );

  tb_top #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) bench ();

  // arbitration counts over each fairness window
  bit window_q = 0;

  always @(posedge bench.clk) begin
    if (bench.probe_window && !window_q) phk_arb_probe_clear();
    if (!bench.probe_window && window_q) phk_arb_probe_report(bench.probe_label, MESH_X, MESH_Y);
    window_q <= bench.probe_window;
  end

endmodule
