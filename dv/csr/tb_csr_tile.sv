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

  // reset guard of one source tile, against its own model
  localparam int unsigned GUARD_NODES = 64;
  localparam logic [NODE_W-1:0] GUARD_NODE = 6'd5;

  logic                     guard_reset_valid;
  logic [       NODE_W-1:0] guard_reset_src;
  logic [       NODE_W-1:0] guard_reset_dest;
  logic [  GUARD_NODES-1:0] guard_drained;
  logic                     guard_read_valid;
  logic [COUNTER_IDX_W-1:0] guard_read_index;
  logic                     guard_read_ack;
  logic [    COUNTER_W-1:0] guard_read_data;
  logic [  GUARD_NODES-1:0] guard_model;
  int unsigned              guard_checked;
  int unsigned              guard_blocked_seen;

  phk_reset_guard #(
      .NODES(GUARD_NODES)
  ) guard (
      .clk        (clk),
      .rst_n      (rst_n),
      .node_id    (GUARD_NODE),
      .reset_valid(guard_reset_valid),
      .reset_src  (guard_reset_src),
      .reset_dest (guard_reset_dest),
      .drained    (guard_drained),
      .read_valid (guard_read_valid),
      .read_index (guard_read_index),
      .read_ack   (guard_read_ack),
      .read_data  (guard_read_data)
  );

  // the flag of a reset is set in its own cycle and cleared in any later cycle that reads drained
  always @(posedge clk) begin
    if (!rst_n) begin
      guard_model = '0;
    end else begin
      guard_model &= ~guard_drained;
      if (guard_reset_valid && guard_reset_src == GUARD_NODE && 32'(guard_reset_dest) < GUARD_NODES) begin
        guard_model[guard_reset_dest] = 1'b1;
      end
    end
  end

  task automatic guard_read(logic [COUNTER_IDX_W-1:0] index, output logic [COUNTER_W-1:0] value);
    logic [GUARD_NODES-1:0] blocked;
    guard_read_valid = 1'b1;
    guard_read_index = index;
    @(negedge clk);
    guard_read_valid = 1'b0;
    blocked = guard_model & ~guard_drained;
    @(negedge clk);
    if (guard_read_ack !== 1'b1) fail("guard read not answered in two cycles");
    value = guard_read_data;
    case (index)
      READ_GUARD_LO: if (value !== blocked[31:0]) fail($sformatf("guard word 0 %h, expected %h", value, blocked[31:0]));
      READ_GUARD_HI: if (value !== blocked[63:32]) fail($sformatf("guard word 1 %h, expected %h", value, blocked[63:32]));
      default: if (value !== COUNTER_W'(|guard_model)) fail($sformatf("settling %0d, expected %0d", value, |guard_model));
    endcase
    if (blocked != '0) guard_blocked_seen++;
    guard_checked++;
  endtask

  task automatic guard_round(int unsigned steps);
    logic [COUNTER_W-1:0] value;
    for (int unsigned step = 0; step < steps; step++) begin
      guard_reset_valid = ($urandom_range(3, 0) == 0);
      guard_reset_src = ($urandom_range(1, 0) == 0) ? GUARD_NODE : NODE_W'($urandom());
      guard_reset_dest = NODE_W'($urandom_range(GUARD_NODES - 1, 0));
      for (int dest = 0; dest < GUARD_NODES; dest++) begin
        if ($urandom_range(15, 0) == 0) guard_drained[dest] = !guard_drained[dest];
      end
      case ($urandom_range(3, 0))
        0: guard_read(READ_GUARD_LO, value);
        1: guard_read(READ_GUARD_HI, value);
        2: guard_read(READ_SETTLING, value);
        default: @(negedge clk);
      endcase
    end
    guard_reset_valid = 1'b0;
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
    guard_reset_valid = 1'b0;
    guard_reset_src = '0;
    guard_reset_dest = '0;
    guard_drained = '0;
    guard_read_valid = 1'b0;
    guard_read_index = '0;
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
      guard_round(200);
      if ($urandom_range(2, 0) == 0) begin
        clear_all();
        check_all();
      end
    end
    if (reads_checked == 0 || (rounds > 3 && reports_checked == 0)) fail("nothing checked");
    if (guard_checked == 0 || guard_blocked_seen == 0) fail("reset guard not checked");
    $display("tile counters: reads checked %0d, reports checked %0d", reads_checked,
             reports_checked);
    $display("reset guard: reads checked %0d, %0d with a blocked pair", guard_checked,
             guard_blocked_seen);
    done = 1'b1;
  end

endmodule
