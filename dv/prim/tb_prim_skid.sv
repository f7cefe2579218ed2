module tb_prim_skid #(
    parameter int unsigned WIDTH = 16
) (
    input logic clk
);

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned STREAM_START = 5000;
  localparam int unsigned STREAM_CHECK = 5100;
  localparam int unsigned RESET_CYCLE = 2000;
  localparam int unsigned RESET_EDGE_PERIOD = 300;

  int errors = 0;
  int checks = 0;
  int transfers = 0;
  int one_edge_resets = 0;
  string first_failure = "";

  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] model[$];

  // idle until a test runs
  initial begin
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
  end

  phk_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (first_failure == "") first_failure = $sformatf("skid: %s", what);
      if (errors <= 10) $display("ERROR: skid: %s", what);
    end
  endfunction

  task automatic reset_dut();
    rst_n     = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model.delete();
  endtask

  // rst_n low for exactly one edge with a word stalled at the output and another offered
  task automatic reset_one_edge();
    rst_n = 1'b0;
    in_valid = 1'b1;
    in_data = WIDTH'($urandom);
    out_ready = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    in_valid = 1'b0;
    model.delete();
  endtask

  task automatic run(bit one_edge = 1'b0);
    int unsigned valid_percent;
    int unsigned ready_percent;
    int unsigned stream_transfers;
    logic ready_seen;
    logic out_fire;
    logic in_fire;
    logic [WIDTH-1:0] word;
    bit reset_due;

    reset_dut();
    reset_due = 1'b0;
    stream_transfers = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // phases: random, stalled sink, streaming
      if (cycle >= STREAM_START) begin
        valid_percent = 100;
        ready_percent = 100;
      end else begin
        case ((cycle / 250) % 3)
          0: begin
            valid_percent = 70;
            ready_percent = 50;
          end
          1: begin
            valid_percent = 90;
            ready_percent = 15;
          end
          default: begin
            valid_percent = 40;
            ready_percent = 90;
          end
        endcase
      end
      if (cycle == RESET_CYCLE) reset_dut();
      if (one_edge && cycle < STREAM_START && cycle % RESET_EDGE_PERIOD == 0) reset_due = 1'b1;
      if (reset_due && out_valid) begin
        reset_one_edge();
        reset_due = 1'b0;
        one_edge_resets++;
      end

      // output against the queue
      expect_true(out_valid == (model.size() > 0), $sformatf(
                  "out_valid %b with %0d held", out_valid, model.size()));
      if (out_valid && model.size() > 0) begin
        expect_true(out_data == model[0], $sformatf("out_data %h expected %h", out_data, model[0]));
      end
      expect_true(model.size() <= 2, "more than two entries accepted");

      // a source holds its word until accepted
      if (!in_valid || in_ready) begin
        in_valid = ($urandom_range(99) < valid_percent);
        in_data  = WIDTH'($urandom);
      end
      out_ready = ($urandom_range(99) < ready_percent);
      #1;

      // in_ready must not follow out_ready in the same cycle
      ready_seen = in_ready;
      out_ready  = !out_ready;
      #1;
      expect_true(in_ready == ready_seen, "in_ready depends on out_ready");
      out_ready = !out_ready;
      #1;

      out_fire = out_valid && out_ready;
      in_fire = in_valid && in_ready;
      word = in_data;
      @(posedge clk);
      #1;
      if (out_fire) begin
        void'(model.pop_front());
        transfers++;
        if (cycle > STREAM_CHECK) stream_transfers++;
      end
      if (in_fire) model.push_back(word);
    end
    expect_true(transfers > CYCLES / 4, "traffic too light to be meaningful");
    if (one_edge) expect_true(one_edge_resets >= STREAM_START / RESET_EDGE_PERIOD - 1, $sformatf(
                              "only %0d one-edge resets", one_edge_resets));
    expect_true(
        stream_transfers == CYCLES - STREAM_CHECK - 1, $sformatf(
        "streaming moved %0d words in %0d cycles", stream_transfers, CYCLES - STREAM_CHECK - 1));
  endtask

endmodule
