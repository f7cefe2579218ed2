module tb_csr_tile
  import phk_pkg::*;
(
    input  logic  clk,
    input  string test_name,
    output bit    done
);

  localparam int unsigned UNITS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned READ_TIMEOUT = 16;

  logic rst_n;

  phk_stat_if stats[UNITS] ();
  phk_csr_if csr ();

  phk_tile_stats dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ingress_stat (stats[0]),
      .admit_stat   (stats[1]),
      .router_stat  (stats[2]),
      .egress_stat  (stats[3]),
      .admit_drained(drive_drained),
      .csr          (csr)
  );

  stat_inc_t [UNITS-1:0] drive_inc;
  logic      [MAX_NODES-1:0] drive_drained;
  err_evt_t  [UNITS-1:0] drive_err;
  logic      [UNITS-1:0][NUM_ERR_KINDS-1:0] drive_seen;

  for (genvar unit = 0; unit < UNITS; unit++) begin : gen_unit
    assign stats[unit].inc = drive_inc[unit];
    assign stats[unit].err = drive_err[unit];
    assign stats[unit].err_seen = drive_seen[unit];
  end

  // reference counters and the expected report one cycle behind
  longint unsigned                     model_count       [NUM_COUNTERS];
  logic            [NUM_ERR_KINDS-1:0] expected_seen;
  err_evt_t                            expected_first;
  longint unsigned                     cycle;
  int unsigned                         increment_percent;
  int unsigned                         error_percent;
  int unsigned                         reads_checked;
  int unsigned                         reports_checked;
  bit                                  read_done;
  logic            [    COUNTER_W-1:0] read_value;

  task automatic fail(string reason);
    $display("TEST FAILED: tile counters: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // every kind of every unit is seen, the lowest kind is reported, and between units of the
  // same kind the first unit; the start of a fence goes ahead of every kind
  function automatic int unsigned rank(err_evt_t report);
    return (report.kind == ERR_FLOW_FENCED && report.detail[3]) ? 0 : int'(report.kind) + 1;
  endfunction

  function automatic void expect_reports();
    expected_seen  = '0;
    expected_first = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      expected_seen |= drive_seen[unit];
      if (drive_err[unit].valid) begin
        if (!expected_first.valid || rank(drive_err[unit]) < rank(expected_first)) begin
          expected_first = drive_err[unit];
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    read_done = 1'b0;
    if (!rst_n) begin
      foreach (model_count[index]) model_count[index] = 0;
      expected_seen  = '0;
      expected_first = '0;
    end else begin
      if (csr.err_seen !== expected_seen || csr.err_first !== expected_first) begin
        fail($sformatf(
             "report seen %h first %p, expected %h %p",
             csr.err_seen,
             csr.err_first,
             expected_seen,
             expected_first
             ));
      end
      if (expected_first.valid) reports_checked++;
      if (csr.rd_ack) begin
        read_done  = 1'b1;
        read_value = csr.rd_data;
      end
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        for (int unit = 0; unit < UNITS; unit++) model_count[index] += drive_inc[unit][index];
      end
      expect_reports();
    end
  end

  // unit activity
  always @(negedge clk) begin
    drive_inc = '0;
    drive_err = '0;
    drive_seen = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      if ($urandom_range(99, 0) < increment_percent) begin
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          if ($urandom_range(3, 0) == 0) drive_inc[unit][index] = INC_W'($urandom());
        end
      end
      if ($urandom_range(99, 0) < error_percent) begin
        drive_err[unit].valid  = 1'b1;
        drive_err[unit].kind   = err_kind_e'($urandom_range(NUM_ERR_KINDS - 1, 0));
        drive_err[unit].detail = DETAIL_W'($urandom());
        drive_seen[unit][drive_err[unit].kind] = 1'b1;
        // a unit gives its lowest kind as the event, so extra kinds are higher
        for (int kind = int'(drive_err[unit].kind) + 1; kind < NUM_ERR_KINDS; kind++) begin
          if ($urandom_range(7, 0) == 0) drive_seen[unit][kind] = 1'b1;
        end
      end
    end
  end

  task automatic read_counter(int index, output logic [COUNTER_W-1:0] value);
    int unsigned waited = 0;
    csr.rd_valid = 1'b1;
    csr.rd_index = COUNTER_IDX_W'(index);
    @(negedge clk);
    csr.rd_valid = 1'b0;
    while (!read_done) begin
      @(negedge clk);
      if (++waited > READ_TIMEOUT) fail("counter read not answered");
    end
    value = read_value;
  endtask

  // with the units quiet for a while every counter must be exact
  task automatic check_all();
    logic [COUNTER_W-1:0] value;
    increment_percent = 0;
    repeat (8) @(negedge clk);
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      read_counter(index, value);
      if (value !== COUNTER_W'(model_count[index])) begin
        fail($sformatf(
             "counter %0d reads %0d, expected %0d", index, value, COUNTER_W'(model_count[index])));
      end
      reads_checked++;
    end
    check_drained();
  endtask

  // the two words of the admission drain status, sampled as the read enters the tile
  task automatic check_drained();
    logic [COUNTER_W-1:0] value;
    for (int half = 0; half < 2; half++) begin
      drive_drained = {$urandom(), $urandom()};
      read_counter(int'(READ_DRAINED_LO) + half, value);
      if (value !== drive_drained[32*half+:32]) begin
        fail($sformatf("drain status word %0d reads %h, expected %h", half, value,
                       drive_drained[32*half+:32]));
      end
      reads_checked++;
    end
  endtask

  task automatic clear_all();
    increment_percent = 0;
    repeat (8) @(negedge clk);
    csr.counters_clear = 1'b1;
    @(negedge clk);
    csr.counters_clear = 1'b0;
    foreach (model_count[index]) model_count[index] = 0;
  endtask

  initial begin
    int unsigned rounds;
    done = 1'b0;
    rst_n = 1'b0;
    csr.cfg = '0;
    csr.counters_clear = 1'b0;
    csr.rd_valid = 1'b0;
    csr.rd_index = '0;
    drive_drained = '0;
    increment_percent = 0;
    error_percent = 0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    rounds = (test_name == "directed") ? 3 : 40;

    check_all();
    for (int round = 0; round < rounds; round++) begin
      increment_percent = $urandom_range(100, 20);
      error_percent = $urandom_range(40, 0);
      repeat ($urandom_range(400, 20)) @(negedge clk);
      if (test_name == "reset" && $urandom_range(3, 0) == 0) begin
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
      check_all();
      if ($urandom_range(2, 0) == 0) begin
        clear_all();
        check_all();
      end
    end
    if (reads_checked == 0 || (rounds > 3 && reports_checked == 0)) fail("nothing checked");
    $display("tile counters: reads checked %0d, reports checked %0d", reads_checked,
             reports_checked);
    done = 1'b1;
  end

endmodule
