`timescale 1ns / 10ps

module tb_gate_cells;

  localparam int STAGES = 5;
  localparam int CHAINS = 4;
  localparam int CYCLES = 200;
  // a QN stage inverts, so stages 1 and 3 hold the complement of the bit they delay
  localparam logic [STAGES-1:0] INVERTED = 5'b01010;

  logic clk;
  logic d;
  logic [CHAINS-1:0][STAGES-1:0] stage;
  logic [STAGES-1:0] rise_history;
  logic [STAGES-1:0] fall_history;
  logic [STAGES-1:0] expected;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Each chain is also placed in reverse order, because the order of the instances decides
  // which flop of a pair a simulator may update first.
  gate_cells_rise #(.BACKWARD(1'b0)) u_rise (
      .clk(clk),
      .d  (d),
      .q  (stage[0])
  );
  gate_cells_rise #(.BACKWARD(1'b1)) u_rise_backward (
      .clk(clk),
      .d  (d),
      .q  (stage[1])
  );
  gate_cells_fall #(.BACKWARD(1'b0)) u_fall (
      .clk(clk),
      .d  (d),
      .q  (stage[2])
  );
  gate_cells_fall #(.BACKWARD(1'b1)) u_fall_backward (
      .clk(clk),
      .d  (d),
      .q  (stage[3])
  );

  // The input changes after both clock edges, so a flop that loads on the wrong edge holds a
  // different bit from the expected one. Every stage is checked after both edges, once every
  // stage has loaded a driven bit.
  initial begin
    errors = 0;
    d = 1'b0;
    rise_history = '0;
    fall_history = '0;
    for (int edge_count = 0; edge_count < 2 * CYCLES; edge_count++) begin
      @(clk);
      if (clk) rise_history = {rise_history[STAGES-2:0], d};
      else fall_history = {fall_history[STAGES-2:0], d};
      #1;
      if (edge_count > 2 * STAGES) begin
        for (int chain = 0; chain < CHAINS; chain++) begin
          expected = (chain < CHAINS / 2 ? rise_history : fall_history) ^ INVERTED;
          if (stage[chain] !== expected) begin
            $display("edge %0d: chain %0d holds %b, expected %b", edge_count, chain,
                     stage[chain], expected);
            errors++;
          end
        end
      end
      d = 1'($urandom);
    end
    $display("gate cells: %s, %0d errors, %0d cycles", errors ? "FAIL" : "PASS", errors, CYCLES);
    $finish;
  end

endmodule

module gate_cells_rise #(
    parameter bit BACKWARD = 1'b0
) (
    input  logic       clk,
    input  logic       d,
    output logic [4:0] q
);

  if (BACKWARD) begin : gen_backward
    DFFHQNx1_ASAP7_75t_R u_stage4 (.QN(q[4]), .D(q[3]), .CLK(clk));
    DFFHQNx3_ASAP7_75t_R u_stage3 (.QN(q[3]), .D(q[2]), .CLK(clk));
    DFFHQNx2_ASAP7_75t_R u_stage2 (.QN(q[2]), .D(q[1]), .CLK(clk));
    DFFHQNx1_ASAP7_75t_R u_stage1 (.QN(q[1]), .D(q[0]), .CLK(clk));
    DFFHQx4_ASAP7_75t_R u_stage0 (.Q(q[0]), .D(d), .CLK(clk));
  end else begin : gen_forward
    DFFHQx4_ASAP7_75t_R u_stage0 (.Q(q[0]), .D(d), .CLK(clk));
    DFFHQNx1_ASAP7_75t_R u_stage1 (.QN(q[1]), .D(q[0]), .CLK(clk));
    DFFHQNx2_ASAP7_75t_R u_stage2 (.QN(q[2]), .D(q[1]), .CLK(clk));
    DFFHQNx3_ASAP7_75t_R u_stage3 (.QN(q[3]), .D(q[2]), .CLK(clk));
    DFFHQNx1_ASAP7_75t_R u_stage4 (.QN(q[4]), .D(q[3]), .CLK(clk));
  end

endmodule

module gate_cells_fall #(
    parameter bit BACKWARD = 1'b0
) (
    input  logic       clk,
    input  logic       d,
    output logic [4:0] q
);

  if (BACKWARD) begin : gen_backward
    DFFLQNx1_ASAP7_75t_R u_stage4 (.QN(q[4]), .D(q[3]), .CLK(clk));
    DFFLQNx3_ASAP7_75t_R u_stage3 (.QN(q[3]), .D(q[2]), .CLK(clk));
    DFFLQNx2_ASAP7_75t_R u_stage2 (.QN(q[2]), .D(q[1]), .CLK(clk));
    DFFLQNx1_ASAP7_75t_R u_stage1 (.QN(q[1]), .D(q[0]), .CLK(clk));
    DFFLQx4_ASAP7_75t_R u_stage0 (.Q(q[0]), .D(d), .CLK(clk));
  end else begin : gen_forward
    DFFLQx4_ASAP7_75t_R u_stage0 (.Q(q[0]), .D(d), .CLK(clk));
    DFFLQNx1_ASAP7_75t_R u_stage1 (.QN(q[1]), .D(q[0]), .CLK(clk));
    DFFLQNx2_ASAP7_75t_R u_stage2 (.QN(q[2]), .D(q[1]), .CLK(clk));
    DFFLQNx3_ASAP7_75t_R u_stage3 (.QN(q[3]), .D(q[2]), .CLK(clk));
    DFFLQNx1_ASAP7_75t_R u_stage4 (.QN(q[4]), .D(q[3]), .CLK(clk));
  end

endmodule
