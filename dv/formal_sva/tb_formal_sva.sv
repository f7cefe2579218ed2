module tb_formal_sva;
  import phk_pkg::*;
  import phk_formal_pkg::*;

  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam int unsigned NODE_ID = 5;
  localparam int unsigned CLASSES = 1;
  localparam int unsigned DEPTH = 2;
  localparam int unsigned SEQ_BITS = 3;
  localparam int unsigned DRAIN_CYCLES = 64;
  localparam int unsigned STALL_BOUND = 6;
  localparam int unsigned VCS = 2 * CLASSES;
  localparam int unsigned VC_INDEX_W = $clog2(VCS);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned HELD_W = $clog2(DEPTH + 2);
  localparam int unsigned INSIDE_W = $clog2(NUM_PORTS * VCS * DEPTH + 1);
  localparam int unsigned STALL_W = $clog2(STALL_BOUND + 1);
  localparam int CYCLE_LIMIT = 200000;

  logic                                                    clk;
  logic                                                    rst_n;
  cfg_t                                                    cfg;
  logic   [    TIME_W-1:0]                                 now;
  logic   [ NUM_PORTS-1:0]                                 send_valid;
  logic   [ NUM_PORTS-1:0][VC_INDEX_W-1:0]                 send_vc;
  logic   [ NUM_PORTS-1:0]                                 send_head;
  logic   [ NUM_PORTS-1:0]                                 send_tail;
  route_t [ NUM_PORTS-1:0]                                 send_route;
  mode_e  [ NUM_PORTS-1:0]                                 send_mode;
  logic   [ NUM_PORTS-1:0]                                 send_mark;
  logic   [ NUM_PORTS-1:0][    TIME_W-1:0]                 send_birth;
  logic   [ NUM_PORTS-1:0]                                 return_valid;
  logic   [ NUM_PORTS-1:0][VC_INDEX_W-1:0]                 return_vc;
  logic                                                    drain;
  logic   [    PORT_W-1:0]                                 watch_port;
  logic   [VC_INDEX_W-1:0]                                 watch_vc;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][   COUNT_W-1:0] send_credits;
  logic   [ NUM_PORTS-1:0][       VCS-1:0]                 send_open;
  logic   [ NUM_PORTS-1:0]                                 credit_valid;
  logic   [ NUM_PORTS-1:0][      VC_W-1:0]                 credit_vc;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][    HELD_W-1:0] held;
  logic   [ NUM_PORTS-1:0]                                 out_valid;
  logic   [ NUM_PORTS-1:0][      VC_W-1:0]                 out_vc;
  logic   [ NUM_PORTS-1:0]                                 out_head;
  logic   [ NUM_PORTS-1:0]                                 out_tail;
  logic   [ NUM_PORTS-1:0][    PORT_W-1:0]                 out_source_port;
  logic   [ NUM_PORTS-1:0][VC_INDEX_W-1:0]                 out_source_vc;
  logic   [ NUM_PORTS-1:0][  SEQ_BITS-1:0]                 out_seq;
  logic   [ NUM_PORTS-1:0][    NODE_W-1:0]                 out_dest;
  mode_e  [ NUM_PORTS-1:0]                                 out_mode;
  route_t [ NUM_PORTS-1:0]                                 out_route;
  logic   [ NUM_PORTS-1:0][       VCS-1:0]                 out_open;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][    PORT_W-1:0] owner_port;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][VC_INDEX_W-1:0] owner_vc;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][  SEQ_BITS-1:0] owner_seq;
  logic                                                    mark_sent;
  logic                                                    mark_left;
  logic   [ NUM_PORTS-1:0]                                 mark_out;
  logic   [ NUM_PORTS-1:0]                                 watch_out;
  logic   [  SEQ_BITS-1:0]                                 watch_expected;
  logic   [    SEQ_BITS:0]                                 watch_outstanding;
  logic                                                    draining;
  logic                                                    drain_done;
  logic   [  INSIDE_W-1:0]                                 held_inside;
  logic   [   STALL_W-1:0]                                 stall_cycles;

  phk_formal_env #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .NODE_ID     (NODE_ID),
      .CLASSES     (CLASSES),
      .DEPTH       (DEPTH),
      .SEQ_BITS    (SEQ_BITS),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .STALL_BOUND (STALL_BOUND)
  ) u_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .now              (now),
      .send_valid       (send_valid),
      .send_vc          (send_vc),
      .send_head        (send_head),
      .send_tail        (send_tail),
      .send_route       (send_route),
      .send_mode        (send_mode),
      .send_mark        (send_mark),
      .send_birth       (send_birth),
      .return_valid     (return_valid),
      .return_vc        (return_vc),
      .drain            (drain),
      .watch_port       (watch_port),
      .watch_vc         (watch_vc),
      .send_credits     (send_credits),
      .send_open        (send_open),
      .credit_valid     (credit_valid),
      .credit_vc        (credit_vc),
      .held             (held),
      .out_valid        (out_valid),
      .out_vc           (out_vc),
      .out_head         (out_head),
      .out_tail         (out_tail),
      .out_source_port  (out_source_port),
      .out_source_vc    (out_source_vc),
      .out_seq          (out_seq),
      .out_dest         (out_dest),
      .out_mode         (out_mode),
      .out_route        (out_route),
      .out_open         (out_open),
      .owner_port       (owner_port),
      .owner_vc         (owner_vc),
      .owner_seq        (owner_seq),
      .mark_sent        (mark_sent),
      .mark_left        (mark_left),
      .mark_out         (mark_out),
      .watch_out        (watch_out),
      .watch_expected   (watch_expected),
      .watch_outstanding(watch_outstanding),
      .draining         (draining),
      .drain_done       (drain_done),
      .held_inside      (held_inside),
      .stall_cycles     (stall_cycles)
  );

  phk_formal_sva_checker #(
      .MESH_X  (MESH_X),
      .NODE_ID (NODE_ID),
      .CLASSES (CLASSES),
      .DEPTH   (DEPTH),
      .SEQ_BITS   (SEQ_BITS),
      .STALL_BOUND(STALL_BOUND)
  ) u_checker (
      .clk              (clk),
      .rst_n            (rst_n),
      .xy_only          (cfg.xy_only),
      .send_valid       (send_valid),
      .send_vc          (send_vc),
      .send_head        (send_head),
      .send_tail        (send_tail),
      .send_route       (send_route),
      .send_mode        (send_mode),
      .send_mark        (send_mark),
      .return_valid     (return_valid),
      .return_vc        (return_vc),
      .watch_port       (watch_port),
      .watch_vc         (watch_vc),
      .send_credits     (send_credits),
      .send_open        (send_open),
      .credit_valid     (credit_valid),
      .credit_vc        (credit_vc),
      .held             (held),
      .out_valid        (out_valid),
      .out_vc           (out_vc),
      .out_head         (out_head),
      .out_tail         (out_tail),
      .out_source_port  (out_source_port),
      .out_source_vc    (out_source_vc),
      .out_seq          (out_seq),
      .out_dest         (out_dest),
      .out_mode         (out_mode),
      .out_route        (out_route),
      .out_open         (out_open),
      .owner_port       (owner_port),
      .owner_vc         (owner_vc),
      .owner_seq        (owner_seq),
      .mark_sent        (mark_sent),
      .mark_left        (mark_left),
      .mark_out         (mark_out),
      .watch_out        (watch_out),
      .watch_expected   (watch_expected),
      .watch_outstanding(watch_outstanding),
      .draining         (draining),
      .drain_done       (drain_done),
      .held_inside      (held_inside),
      .stall_cycles     (stall_cycles)
  );

  string                                        test_name;
  int                                           seed;
  int                                           cycle;
  int                                           traffic_cycles;
  int                                           send_percent;
  int                                           tail_percent;
  int                                           return_percent;
  int                                           reset_cycle;
  int                                           mark_index;
  int                                           watch_sent;
  int                                           flits_in;
  int                                           flits_out;
  int                                           heads_out;
  int                                           escape_heads;
  int                                           parallel_cycles;
  int                                           both_open_cycles;
  int                                           local_follows;
  int                                           failures;
  int                                           drain_start;
  int                                           drain_used;
  int                                           longest_stall = 0;
  int                                           drains;
  int                                           episode;
  int                                           drain_cycle;
  logic  [NUM_PORTS-1:0][VCS-1:0][SEQ_BITS-1:0] expected_seq;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    failures++;
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    $fatal(1, "tb_formal_sva: %s", message);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // index of the tagged flit on the watched vc, low enough that short episodes reach it
  function automatic int mark_range();
    if (drains > 1) return traffic_cycles / 100;
    return (traffic_cycles / 10 < 300) ? traffic_cycles / 10 : 300;
  endfunction

  // legal route and mode for a head
  task automatic draw_head(input int port, input logic escape_kind, output route_t route,
                           output mode_e mode);
    do begin
      route.dx = dir_e'($urandom_range(2, 0));
      route.dy = dir_e'($urandom_range(2, 0));
      mode = mode_e'($urandom_range(1, 0));
    end while (!arrival_legal(
        port, escape_kind, route, mode, cfg.xy_only
    ));
  endtask

  // legal stimulus for the next edge
  task automatic drive_next();
    send_valid = '0;
    send_head = '0;
    send_tail = '0;
    send_mark = '0;
    return_valid = '0;
    if (!rst_n) return;

    for (int port = 0; port < NUM_PORTS; port++) begin
      int vc;
      vc = int'($urandom_range(VCS - 1, 0));
      send_vc[port] = VC_INDEX_W'(vc);
      send_birth[port] = now - TIME_W'($urandom_range(40000, 0));
      if (draining) begin
        for (int offset = 0; offset < VCS; offset++) begin
          int candidate;
          candidate = (vc + offset) % VCS;
          if (!send_valid[port] && send_open[port][candidate] &&
              send_credits[port][candidate] != '0) begin
            send_valid[port] = 1'b1;
            send_vc[port] = VC_INDEX_W'(candidate);
            send_tail[port] = 1'b1;
          end
        end
      end else if (chance(send_percent) && send_credits[port][vc] != '0) begin
        if (send_open[port][vc]) begin
          send_valid[port] = 1'b1;
          send_tail[port]  = chance(tail_percent);
        end else if (vc % 2 == 1 || port == int'(PORT_LOCAL) ||
                     send_credits[port][vc] == COUNT_W'(DEPTH)) begin
          send_valid[port] = 1'b1;
          send_head[port]  = 1'b1;
          send_tail[port]  = chance(tail_percent);
          draw_head(port, vc % 2 == 1, send_route[port], send_mode[port]);
        end
      end
      if (send_valid[port] && port == int'(watch_port) && send_vc[port] == watch_vc) begin
        send_mark[port] = 1'(watch_sent == mark_index);
        watch_sent++;
      end
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      int vc;
      vc = int'($urandom_range(VCS - 1, 0));
      if (draining || chance(return_percent)) begin
        for (int offset = 0; offset < VCS; offset++) begin
          int candidate;
          candidate = (vc + offset) % VCS;
          if (!return_valid[port] && held[port][candidate] != '0) begin
            return_valid[port] = 1'b1;
            return_vc[port] = VC_INDEX_W'(candidate);
          end
        end
      end
    end
  endtask

  // order of every input vc
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_seq <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (out_valid[port]) begin
          if (out_seq[port] != expected_seq[out_source_port[port]][out_source_vc[port]]) begin
            fail($sformatf(
                 "output %0d carried seq %0d from input %0d vc %0d, expected %0d",
                 port,
                 out_seq[port],
                 out_source_port[port],
                 out_source_vc[port],
                 expected_seq[out_source_port[port]][out_source_vc[port]]
                 ));
          end
          expected_seq[out_source_port[port]][out_source_vc[port]] <=
              expected_seq[out_source_port[port]][out_source_vc[port]] + 1'b1;
        end
      end
    end
  end

  // activity counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flits_in <= 0;
      flits_out <= 0;
      heads_out <= 0;
      escape_heads <= 0;
      both_open_cycles <= 0;
      parallel_cycles <= 0;
      local_follows <= 0;
    end else begin
      flits_in  <= flits_in + $countones(send_valid);
      flits_out <= flits_out + $countones(out_valid);
      heads_out <= heads_out + $countones(out_valid & out_head);
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (out_valid[port] && out_head[port] && out_vc[port][0]) escape_heads <= escape_heads + 1;
        if (out_open[port] == '1) both_open_cycles <= both_open_cycles + 1;
      end
      if ($countones(out_valid) > 1) parallel_cycles <= parallel_cycles + 1;
      if (send_valid[PORT_LOCAL] && send_head[PORT_LOCAL] && send_vc[PORT_LOCAL] == '0 &&
          send_credits[PORT_LOCAL][0] != COUNT_W'(DEPTH)) begin
        local_follows <= local_follows + 1;
      end
    end
  end

  // kept across resets, so the longest stall of every drain is reported
  always @(posedge clk) begin
    if (int'(stall_cycles) > longest_stall) longest_stall <= int'(stall_cycles);
  end

  function automatic void check_drained();
    if (held != '0) fail("receivers still hold flits after the drain");
    if (flits_out != flits_in) fail($sformatf("%0d flits in, %0d out", flits_in, flits_out));
    if (!mark_sent || !mark_left) begin
      fail($sformatf(
           "tagged flit was not sent and delivered (drain %0d, index %0d, %0d sent on the vc)",
           episode,
           mark_index,
           watch_sent
           ));
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) traffic_cycles = 100000;
    if (!$value$plusargs("drains=%d", drains)) drains = 1;
    send_percent = int'($urandom_range(90, 40));
    tail_percent = int'($urandom_range(50, 15));
    return_percent = int'($urandom_range(90, 30));
    reset_cycle = -1;
    drain_used = -1;
    cfg = '0;
    cfg.port_enable = '1;
    cfg.class_weight = {NUM_CLASSES{WEIGHT_RESET}};
    cfg.c0_rate = 8'($urandom_range(255, 1));
    cfg.c0_burst = 12'($urandom_range(64, 1));
    cfg.stall_limit = STALL_LIMIT_RESET;
    cfg.gap_limit = GAP_LIMIT_RESET;
    case (test_name)
      "random": ;
      "xy_only": cfg.xy_only = 1'b1;
      "heavy": begin
        send_percent   = 100;
        return_percent = 25;
      end
      "single_flit": tail_percent = 100;
      "reset": reset_cycle = int'($urandom_range(15000, 5000));
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    watch_port = PORT_W'($urandom_range(NUM_PORTS - 1, 0));
    watch_vc   = VC_INDEX_W'($urandom_range(VCS - 1, 0));
    mark_index = int'($urandom_range(mark_range(), 0));
    $display("test %s seed %0d: send %0d%% tail %0d%% return %0d%% xy_only %0d watch %0d/%0d",
             test_name, seed, send_percent, tail_percent, return_percent, cfg.xy_only, watch_port,
             watch_vc);

    drain = 1'b0;
    send_vc = '0;
    send_route = '0;
    send_mode = {NUM_PORTS{MODE_OPEN}};
    send_birth = '0;
    return_vc = '0;
    rst_n = 1'b0;
    cycle = 0;
    drive_next();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    episode = 1;
    drain_cycle = traffic_cycles;
    while (!drain_done || !rst_n || episode < drains) begin
      @(negedge clk);
      cycle++;

      // next episode after a reset of three cycles
      if (drain_done && episode < drains) begin
        check_drained();
        episode++;
        rst_n = 1'b0;
        drain = 1'b0;
        watch_sent = 0;
        mark_index = int'($urandom_range(mark_range(), 0));
        reset_cycle = cycle;
        drain_cycle = cycle + 3 + traffic_cycles;
        drain_used = -1;
      end else if (cycle == reset_cycle) begin
        rst_n = 1'b0;
        watch_sent = 0;
        mark_index = int'($urandom_range(mark_range(), 0));
      end else if (cycle == reset_cycle + 3) begin
        rst_n = 1'b1;
      end
      if (cycle == drain_cycle) begin
        drain = 1'b1;
        drain_start = cycle;
      end
      if (draining && drain_used < 0 && flits_out == flits_in && held == '0) begin
        drain_used = cycle - drain_start;
      end
      if (cycle > CYCLE_LIMIT) fail("watchdog: drain never completed");
      drive_next();
    end
    repeat (2) @(negedge clk);

    $display("flits in %0d out %0d, heads out %0d (escape %0d), parallel %0d, both vcs open %0d",
             flits_in, flits_out, heads_out, escape_heads, parallel_cycles, both_open_cycles);
    $display("local heads behind a tail in vc 0: %0d", local_follows);
    $display("drain took %0d of %0d cycles, longest stall %0d of %0d", drain_used, DRAIN_CYCLES,
             longest_stall, STALL_BOUND);
    check_drained();
    if (episode != drains) fail($sformatf("%0d of %0d drains done", episode, drains));
    if (heads_out < traffic_cycles / 20) fail("too little traffic to be meaningful");
    if (escape_heads == 0) fail("no head used an escape vc");
    if (parallel_cycles == 0) fail("outputs never worked in parallel");
    if (local_follows == 0) fail("no head followed a tail into the local adaptive vc");
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
