module tb_prim_fifo #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4
) (
    input logic clk
);

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned RESET_CYCLE = 2950;
  localparam int unsigned RESET_EDGE_PERIOD = 400;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  int errors = 0;
  int checks = 0;
  int pops = 0;
  int full_cycles = 0;
  int one_edge_resets = 0;
  string first_failure = "";

  logic rst_n;
  logic push;
  logic [WIDTH-1:0] push_data;
  logic pop;
  logic [WIDTH-1:0] pop_data;
  logic empty;
  logic full;
  logic [COUNT_W-1:0] count;

  logic [WIDTH-1:0] model[$];

  // idle until a test runs
  initial begin
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
  end

  phk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (first_failure == "") first_failure = $sformatf("fifo %0d: %s", DEPTH, what);
      if (errors <= 10) $display("ERROR: fifo %0d: %s", DEPTH, what);
    end
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model.delete();
  endtask

  // rst_n low for exactly one edge while the caller goes on pushing and popping
  task automatic reset_one_edge(bit push_value, bit pop_value);
    rst_n = 1'b0;
    push = push_value;
    pop = pop_value;
    push_data = WIDTH'($urandom);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    model.delete();
  endtask

  task automatic run(bit one_edge = 1'b0);
    int unsigned push_percent;
    int unsigned pop_percent;
    bit reset_due;

    reset_dut();
    reset_due = 1'b0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // phases: filling, draining, balanced
      case ((cycle / 300) % 3)
        0: begin
          push_percent = 80;
          pop_percent  = 30;
        end
        1: begin
          push_percent = 30;
          pop_percent  = 80;
        end
        default: begin
          push_percent = 95;
          pop_percent  = 95;
        end
      endcase
      if (cycle == RESET_CYCLE) begin
        // reset with entries held
        expect_true(model.size() > 0 || DEPTH == 1, "reset test started with the fifo empty");
        reset_dut();
      end
      // one-edge resets with entries held, each with another transfer at its edge
      if (one_edge && cycle % RESET_EDGE_PERIOD == 0) reset_due = 1'b1;
      if (reset_due && model.size() > 0) begin
        case (one_edge_resets % 3)
          0: reset_one_edge(1'b1, 1'b0);
          1: reset_one_edge(1'b0, 1'b1);
          default: reset_one_edge(1'b1, 1'b1);
        endcase
        reset_due = 1'b0;
        one_edge_resets++;
      end

      // state before the edge
      expect_true(int'(count) == model.size(), $sformatf(
                  "count %0d expected %0d", count, model.size()));
      expect_true(empty == (model.size() == 0), "empty flag wrong");
      expect_true(full == (model.size() == DEPTH), "full flag wrong");
      if (model.size() > 0) begin
        expect_true(pop_data == model[0], $sformatf("pop_data %h expected %h", pop_data, model[0]));
      end
      if (model.size() == DEPTH) full_cycles++;

      // legal traffic only
      pop = (model.size() > 0) && ($urandom_range(99) < pop_percent);
      push = (model.size() < DEPTH || pop) && ($urandom_range(99) < push_percent);
      push_data = WIDTH'($urandom);

      @(posedge clk);
      #1;
      if (pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (push) model.push_back(push_data);
    end
    expect_true(pops > CYCLES / 4 && full_cycles > 0, "traffic too light to be meaningful");
    if (one_edge) expect_true(one_edge_resets >= CYCLES / RESET_EDGE_PERIOD - 1, $sformatf(
                              "only %0d one-edge resets", one_edge_resets));
  endtask

endmodule
