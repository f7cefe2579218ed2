module tb_router;
  import phk_pkg::*;
  import tb_router_pkg::*;
  import phk_fault_pkg::*;

  localparam int CYCLE_LIMIT = 400000;
  localparam int STALL_LIMIT = 4000;
  // west splits its one flit per cycle between east and north, so the pair reaches about 1.5
  localparam real MATCH_RATE = 1.4;
  // heads at level 2047 arrive this long after birth, 324 cycles short of the zero band
  localparam int TOP_ARRIVAL_AGE = ZERO_FROM_CYCLES - 324;
  // a class 0 flood of 2 inputs of 20-flit packets that outlasts the zero band
  localparam int WRAP_FLOOD_PACKETS = (BAND_EPOCHS * 16 + 1000) / 40;

  logic                         clk;
  logic                         rst_n;
  cfg_t                         cfg;
  logic  [TIME_W-1:0]           now;
  logic  [ PORTS-1:0]           drive_valid;
  logic  [ PORTS-1:0][VC_W-1:0] drive_vc;
  flit_t [ PORTS-1:0]           drive_flit;
  logic  [ PORTS-1:0]           drive_credit_valid;
  logic  [ PORTS-1:0][VC_W-1:0] drive_credit_vc;
  logic  [ PORTS-1:0]           out_valid;
  logic  [ PORTS-1:0][VC_W-1:0] out_vc;
  flit_t [ PORTS-1:0]           out_flit;
  logic  [ PORTS-1:0]           in_credit_valid;
  logic  [ PORTS-1:0][VC_W-1:0] in_credit_vc;

  phk_link_if in_link[PORTS] ();
  phk_link_if out_link[PORTS] ();
  phk_stat_if stat ();

  for (genvar port = 0; port < PORTS; port++) begin : gen_link
    assign in_link[port].valid = drive_valid[port];
    assign in_link[port].vc = drive_vc[port];
    assign in_link[port].flit = drive_flit[port];
    assign in_credit_valid[port] = in_link[port].credit_valid;
    assign in_credit_vc[port] = in_link[port].credit_vc;
    assign out_valid[port] = out_link[port].valid;
    assign out_vc[port] = out_link[port].vc;
    assign out_flit[port] = out_link[port].flit;
    assign out_link[port].credit_valid = drive_credit_valid[port];
    assign out_link[port].credit_vc = drive_credit_vc[port];
  end

  phk_router #(
      .MESH_X (MESH_X),
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .node_id (NODE_W'(NODE_ID)),
      .cfg     (cfg),
      .now     (now),
      .in_link (in_link),
      .out_link(out_link),
      .stat    (stat)
  );

  // environment
  tb_sender     senders      [       PORTS];
  tb_receiver   receivers    [       PORTS];
  tb_scoreboard scoreboard;
  string        test_name;
  int           seed;
  int           cycle;
  int           next_id;
  int           stat_total   [NUM_COUNTERS];
  int           expect_total [NUM_COUNTERS];
  err_evt_t     events       [           $];
  err_evt_t     expect_events[           $];
  bit           check_events;
  bit           running;
  int           stream_cycles[           $];
  int           stream_sent  [           $];
  int           stream_port;
  int           stream_input;
  int           stream_vc;
  int           failures;
  inject_e      buffer_faults[int][int];
  int           corrected_peak;
  int           cover_local_head_queued;
  int           cover_local_head_at_grant;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(string message);
    failures++;
    if (failures <= 20) $display("TB ERROR: %s", message);
  endfunction

  // drive and monitor, sampling the values of the cycle just ended
  always @(posedge clk) begin
    logic [PORTS-1:0] valid_next;
    logic [PORTS-1:0][VC_W-1:0] vc_next;
    flit_t [PORTS-1:0] flit_next;
    logic [PORTS-1:0] credit_next;
    logic [PORTS-1:0][VC_W-1:0] credit_vc_next;
    cycle <= cycle + 1;
    now   <= now + 1'b1;
    valid_next = '0;
    vc_next = '0;
    flit_next = drive_flit;
    credit_next = '0;
    credit_vc_next = '0;
    if (running) begin
      for (int port = 0; port < PORTS; port++) begin
        if (out_valid[port]) begin
          expect_read_event(out_flit[port]);
          scoreboard.receive(cycle - 1, now, port, int'(out_vc[port]), out_flit[port],
                             receivers[port]);
          if (int'(out_vc[port]) < VCS) receivers[port].receive(cycle, int'(out_vc[port]));
          if (port == stream_port && int'(out_vc[port]) == stream_vc) begin
            stream_cycles.push_back(cycle - 1);
          end
        end
        if (in_credit_valid[port]) senders[port].credit(int'(in_credit_vc[port]));
      end
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        stat_total[counter] += int'(stat.inc[counter]);
      end
      if (stat.err.valid) events.push_back(stat.err);
      check_seen();

      for (int port = 0; port < PORTS; port++) begin
        logic [VC_W-1:0] vc;
        flit_t flit;
        if (receivers[port].step(cycle, vc)) begin
          credit_next[port] = 1'b1;
          credit_vc_next[port] = vc;
        end
        if (senders[port].step(cycle, vc, flit)) begin
          valid_next[port] = 1'b1;
          vc_next[port] = vc;
          flit_next[port] = flit;
          flit_next[port].level = AGE_W'(rule_level(int'(TIME_W'(now + 1'b1)), int'(flit.birth)));
          if (port == stream_input && int'(vc) == stream_vc) stream_sent.push_back(cycle);
          expect_event(port, senders[port].last_packet, senders[port].last_index);
        end
      end
    end
    drive_valid <= valid_next;
    drive_vc <= vc_next;
    drive_flit <= flit_next;
    drive_credit_valid <= credit_next;
    drive_credit_vc <= credit_vc_next;
  end

  // side register and side RAM cases reached, counted from the design's own signals
  int cover_arrival_behind_grant[5];
  int cover_same_address;
  int cover_overlap;
  int cover_read_to_front;
  int cover_head_behind_sent;
  int cover_head_lost_first;
  int cover_side_read;
  int cover_second_arrival[6];
  int cover_second[PORTS];
  int cover_second_class0;

  // corrected events of the router in one cycle, and local heads queued behind a packet
  always @(posedge clk) begin
    if (rst_n) begin
      int count;
      count = $countones(dut.arrival_corrected_q) + $countones(dut.side_corrected) +
          $countones(dut.read_corrected);
      if (count > corrected_peak) corrected_peak = count;
      for (int vc = 0; vc < VCS; vc += 2) begin
        if (dut.gen_input[PORT_LOCAL].u_input.arrive[vc] &&
            dut.gen_input[PORT_LOCAL].u_input.fill[vc] != '0 &&
            dut.gen_input[PORT_LOCAL].u_input.arrival_entry.side.ftype[0]) begin
          cover_local_head_queued++;
          if (dut.gen_input[PORT_LOCAL].u_input.sent[vc] &&
              dut.gen_input[PORT_LOCAL].u_input.fill[vc] == 1) begin
            cover_local_head_at_grant++;
          end
        end
      end
    end
  end

  // class 0 second iteration grants on east
  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (dut.second_valid[port] && int'(dut.second_port[port]) == PORT_EAST &&
            int'(dut.second_vc[port]) / 2 == 0) begin
          cover_second_class0++;
        end
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : gen_cover
    logic [VCS-1:0] granted_before;

    always @(posedge clk) begin
      if (!rst_n) begin
        granted_before <= '0;
      end else begin
        granted_before <= dut.gen_input[port].u_input.sent;
        for (int vc = 0; vc < VCS; vc++) begin
          int unsent;
          bit arrive;
          bit sent;
          unsent = int'(dut.gen_input[port].u_input.fill[vc]);
          arrive = dut.gen_input[port].u_input.arrive[vc];
          sent   = dut.gen_input[port].u_input.sent[vc];
          if (arrive && granted_before[vc] && unsent <= 4) begin
            cover_arrival_behind_grant[unsent]++;
          end
          if (arrive && sent && unsent == 1 &&
              dut.gen_input[port].u_input.arrival_entry.side.ftype[0]) begin
            cover_head_behind_sent++;
          end
          if (arrive && !sent && unsent == 0 && dut.front_head[port][vc] &&
              dut.front[port].valid[vc]) begin
            cover_head_lost_first++;
          end
          if (dut.gen_input[port].u_input.side_valid_q &&
              int'(dut.gen_input[port].u_input.side_vc_q) == vc && sent &&
              dut.gen_input[port].u_input.held_q[vc] == 1) begin
            cover_read_to_front++;
          end
        end
        if (dut.gen_input[port].u_input.side_read) cover_side_read++;
        if (dut.second_valid[port]) cover_second[port]++;
        if (dut.second_valid[port] &&
            dut.gen_input[port].u_input.arrive[dut.second_vc[port]] &&
            dut.gen_input[port].u_input.fill[dut.second_vc[port]] < 6) begin
          cover_second_arrival[dut.gen_input[port].u_input.fill[dut.second_vc[port]]]++;
        end
        if (dut.gen_input[port].u_input.side_read && dut.gen_input[port].u_input.side_forward) begin
          cover_same_address++;
        end
        if (dut.first_valid[port] && dut.second_valid[port] &&
            dut.gen_input[port].u_input.refill[dut.first_vc[port]] &&
            dut.gen_input[port].u_input.refill[dut.second_vc[port]]) begin
          cover_overlap++;
        end
      end
    end
  end

  function automatic void require_cover(string what, int count);
    $display("cover %s: %0d", what, count);
    if (count == 0) fail($sformatf("case not reached: %s", what));
  endfunction

  // packet helpers
  function automatic tb_packet make_packet(int port, int max_len = 20);
    tb_packet packet;
    packet = new(port, next_id++, (max_len < 5) ? 5 : max_len);
    if (!packet.randomize()) $fatal(1, "TEST FAILED: packet randomize");
    if (max_len < 5) packet.len = $urandom_range(1, max_len);
    packet.birth = now;
    packet.release_cycle = 0;
    return packet;
  endfunction

  function automatic tb_packet fixed_packet(int port, int dest, int cls, mode_e mode, int len,
                                            bit on_escape);
    tb_packet packet;
    packet = new(port, next_id++);
    packet.dest_x = dest % MESH_X;
    packet.dest_y = dest / MESH_X;
    packet.cls = cls;
    packet.mode = mode;
    packet.len = len;
    packet.on_escape = on_escape;
    packet.error_tail = 0;
    packet.birth = now;
    packet.release_cycle = 0;
    return packet;
  endfunction

  function automatic void send(tb_packet packet);
    packet.build();
    scoreboard.add(packet);
    senders[packet.in_port].add(packet);
  endfunction

  function automatic err_kind_e error_kind(inject_e kind);
    case (kind)
      INJECT_PAYLOAD_DOUBLE: return ERR_ECC_DOUBLE;
      INJECT_CTRL_A_DOUBLE, INJECT_CTRL_B_DOUBLE, INJECT_HDR_A_DOUBLE, INJECT_HDR_B_DOUBLE:
      return ERR_HDR_COPY;
      default: return ERR_ECC_SINGLE;
    endcase
  endfunction

  // a payload double error on a flit that arrives poisoned was counted upstream
  function automatic bit counted(inject_e kind);
    return !(kind inside {INJECT_NONE, INJECT_POISONED_DOUBLE});
  endfunction

  // expected statistics of one injected error
  function automatic void expect_error(tb_packet packet, int index, inject_e kind);
    packet.inject(index, kind);
    if (!counted(kind)) return;
    case (error_kind(
        kind
    ))
      ERR_ECC_DOUBLE: expect_total[CNT_ECC_UNCORRECTED]++;
      ERR_HDR_COPY: expect_total[CNT_HDR_REPAIRS]++;
      default: expect_total[CNT_ECC_CORRECTED]++;
    endcase
  endfunction

  // The event carries the lowest kind of the cycle, and every kind found is in err_seen.
  logic [NUM_ERR_KINDS-1:0] seen_multi[$];
  logic [NUM_ERR_KINDS-1:0] expect_multi[$];

  function automatic void check_seen();
    logic [NUM_ERR_KINDS-1:0] lower;
    if (!stat.err.valid) begin
      if (stat.err_seen != '0) fail($sformatf("error kinds %04h without an event", stat.err_seen));
      return;
    end
    lower = (NUM_ERR_KINDS'(1) << stat.err.kind) - 1'b1;
    if (!stat.err_seen[stat.err.kind] || (stat.err_seen & lower) != '0) begin
      fail($sformatf("event kind %s with kinds %04h", stat.err.kind.name(), stat.err_seen));
    end
    if ($countones(stat.err_seen) > 1) seen_multi.push_back(stat.err_seen);
  endfunction

  // error event expected in the order the errored flits reach the router
  function automatic void expect_event(int port, tb_packet packet, int index);
    err_evt_t event_want;
    if (!counted(packet.injected[index])) return;
    event_want.valid  = 1'b1;
    event_want.kind   = error_kind(packet.injected[index]);
    event_want.detail = DETAIL_W'({PORT_W'(port), VC_W'(packet.vc)});
    expect_events.push_back(event_want);
  endfunction

  // a fault written into an input buffer raises its event when the flit is read
  function automatic void expect_read_event(flit_t flit);
    payload_t payload;
    int id;
    int index;
    err_evt_t event_want;
    tb_packet packet;
    payload = payload_t'(flit.payload[PAYLOAD_W-1:0]);
    id = int'(payload.data[31:0]);
    index = int'(payload.data[47:32]);
    if (!buffer_faults.exists(id) || !buffer_faults[id].exists(index)) return;
    if (!scoreboard.packets.exists(id)) return;
    packet = scoreboard.packets[id];
    event_want.valid  = 1'b1;
    event_want.kind   = error_kind(buffer_faults[id][index]);
    event_want.detail = DETAIL_W'({PORT_W'(packet.in_port), VC_W'(packet.vc)});
    expect_events.push_back(event_want);
  endfunction

  // arm a fault on the next write of flit index of packet into the buffer of its input
  function automatic int add_buffer_fault(tb_packet packet, int index, inject_e kind);
    localparam int HDR_B_LSB = PAYLOAD_CODE_W + EPOCH_W;
    localparam int HDR_A_LSB = HDR_B_LSB + HEADER_CODE_W;
    localparam int CTRL_B_LSB = HDR_A_LSB + HEADER_CODE_W;
    localparam int CTRL_A_LSB = CTRL_B_LSB + CTRL_CODE_W;
    int lsb;
    int width;
    int first;
    int second;
    bit double;
    case (kind)
      INJECT_CTRL_SINGLE, INJECT_CTRL_A_DOUBLE: begin
        lsb = CTRL_A_LSB;
        width = CTRL_CODE_W;
      end
      INJECT_CTRL_B_SINGLE, INJECT_CTRL_B_DOUBLE: begin
        lsb = CTRL_B_LSB;
        width = CTRL_CODE_W;
      end
      INJECT_HDR_SINGLE, INJECT_HDR_A_DOUBLE: begin
        lsb = HDR_A_LSB;
        width = HEADER_CODE_W;
      end
      default: begin
        lsb = HDR_B_LSB;
        width = HEADER_CODE_W;
      end
    endcase
    double = kind inside {INJECT_CTRL_A_DOUBLE, INJECT_CTRL_B_DOUBLE, INJECT_HDR_A_DOUBLE,
                          INJECT_HDR_B_DOUBLE};
    first  = $urandom_range(0, width - 1);
    second = $urandom_range(0, width - 2);
    if (second >= first) second++;
    buffer_faults[packet.id][index] = kind;
    case (error_kind(kind))
      ERR_HDR_COPY: expect_total[CNT_HDR_REPAIRS]++;
      default: expect_total[CNT_ECC_CORRECTED]++;
    endcase
    return phk_fault_add($sformatf("gen_input[%0d].u_input.u_buffer", packet.in_port), 0, 48,
                         longint'({16'(index), 32'(packet.id)}), lsb + first,
                         double ? lsb + second : -1);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_delivered();
    int quiet;
    quiet = 0;
    while (scoreboard.packets_done < scoreboard.packets_total) begin
      @(posedge clk);
      if (cycle > CYCLE_LIMIT) $fatal(1, "TEST FAILED: cycle limit reached");
      if (cycle - scoreboard.last_out_cycle > STALL_LIMIT) begin
        $fatal(1, "TEST FAILED: no progress for %0d cycles, %0d of %0d packets delivered",
               STALL_LIMIT, scoreboard.packets_done, scoreboard.packets_total);
      end
    end
  endtask

  task automatic wait_credits_back();
    bit pending;
    int count;
    count = 0;
    do begin
      @(posedge clk);
      pending = 0;
      for (int port = 0; port < PORTS; port++) begin
        if (receivers[port].total_outstanding() != 0) pending = 1;
      end
      count++;
      if (count > 1000) $fatal(1, "TEST FAILED: downstream credits never drained");
    end while (pending);
    wait_cycles(20);
  endtask

  // random traffic on every input port
  task automatic run_random(int packets_per_port, bit ordered_only, int max_len, bit heavy = 0);
    for (int port = 0; port < PORTS; port++) begin
      senders[port].idle_percent = heavy ? 0 : $urandom_range(0, 60);
      receivers[port].delay_min  = heavy ? 0 : $urandom_range(0, 4);
      receivers[port].delay_max  = receivers[port].delay_min + $urandom_range(0, heavy ? 8 : 30);
    end
    for (int round = 0; round < packets_per_port; round++) begin
      for (int port = 0; port < PORTS; port++) begin
        tb_packet packet;
        packet = make_packet(port, max_len);
        if (ordered_only) begin
          packet.mode = MODE_ORDERED;
          packet.on_escape = 1;
        end
        packet.release_cycle = heavy ? cycle : cycle + round * 4;
        send(packet);
      end
    end
    wait_delivered();
  endtask

  // Rounds of random traffic, each cut by a reset of exactly one edge while every input
  // sends, after which the neighbours are idle and hold every credit, as if reset with the
  // router. Whatever was not wholly out of the router by the reset edge is lost.
  task automatic run_reset_edge(int rounds);
    int lost;
    for (int round = 0; round < rounds; round++) begin
      for (int port = 0; port < PORTS; port++) begin
        senders[port].idle_percent = $urandom_range(0, 30);
        receivers[port].delay_min  = $urandom_range(0, 4);
        receivers[port].delay_max  = receivers[port].delay_min + $urandom_range(0, 20);
        for (int index = 0; index < 30; index++) begin
          tb_packet packet;
          packet = make_packet(port, 20);
          packet.release_cycle = cycle + index * 4;
          send(packet);
        end
      end
      wait_cycles(100 + $urandom_range(100));

      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      drive_valid = '0;
      drive_credit_valid = '0;
      for (int port = 0; port < PORTS; port++) begin
        senders[port].reset();
        receivers[port].reset();
      end
      lost = scoreboard.packets_total;
      scoreboard.reset();
      lost -= scoreboard.packets_total;
      $display("round %0d: one-edge reset at cycle %0d, %0d packets lost", round, cycle, lost);
      if (lost == 0) fail($sformatf("round %0d: reset met no packet in flight", round));
    end

    // traffic as after power-up
    run_random(100, 0, 20);
  endtask

  task automatic run_ecc(inject_e kinds[$], bit all_ports);
    int errored;
    errored = 0;
    check_events = !all_ports;
    for (int port = 0; port < PORTS; port++) begin
      senders[port].idle_percent = 30;
      receivers[port].delay_min  = 0;
      receivers[port].delay_max  = 10;
    end
    for (int round = 0; round < 60; round++) begin
      for (int port = 0; port < PORTS; port++) begin
        tb_packet packet;
        packet = make_packet(port, 8);
        packet.build();
        if (all_ports || port == PORT_WEST) begin
          for (int index = 0; index < int'(packet.len); index++) begin
            inject_e kind;
            if ($urandom_range(0, 99) >= 40) continue;
            kind = kinds[$urandom_range(0, kinds.size()-1)];
            if ((kind == INJECT_HDR_SINGLE || kind == INJECT_HDR_B_SINGLE ||
                 kind == INJECT_HDR_A_DOUBLE || kind == INJECT_HDR_B_DOUBLE) && index != 0) begin
              continue;
            end
            expect_error(packet, index, kind);
            errored++;
          end
        end
        scoreboard.add(packet);
        senders[port].add(packet);
      end
    end
    if (errored == 0) fail("no error injected");
    wait_delivered();
  endtask

  // A payload error and a control or header copy error on one flit arrive in one cycle, so the
  // input reports both kinds at once and the event carries the payload kind.
  task automatic run_two_kinds();
    check_events = 1;
    for (int port = 0; port < PORTS; port++) begin
      senders[port].idle_percent = 30;
      receivers[port].delay_min  = 0;
      receivers[port].delay_max  = 10;
    end
    for (int round = 0; round < 48; round++) begin
      tb_packet packet;
      int index;
      inject_e payload_kind;
      inject_e copy_kind;
      packet = make_packet(PORT_WEST, 4);
      packet.build();
      index = $urandom_range(0, int'(packet.len) - 1);
      payload_kind = (round % 2 == 0) ? INJECT_PAYLOAD_SINGLE : INJECT_PAYLOAD_DOUBLE;
      if (index == 0 && round % 4 < 2) begin
        copy_kind = (round % 8 < 4) ? INJECT_HDR_A_DOUBLE : INJECT_HDR_B_DOUBLE;
      end else begin
        copy_kind = (round % 8 < 4) ? INJECT_CTRL_A_DOUBLE : INJECT_CTRL_B_DOUBLE;
      end
      expect_error(packet, index, copy_kind);
      expect_error(packet, index, payload_kind);
      expect_multi.push_back(NUM_ERR_KINDS'(1) << error_kind(copy_kind) |
                             NUM_ERR_KINDS'(1) << error_kind(payload_kind));
      scoreboard.add(packet);
      senders[PORT_WEST].add(packet);
    end
    wait_delivered();
    // packets of different classes interleave on the link, so only the sets are compared
    seen_multi.sort();
    expect_multi.sort();
    if (seen_multi != expect_multi) begin
      fail($sformatf("reports with two kinds %p, expected %p", seen_multi, expect_multi));
    end
  endtask

  // class shares on one output port under saturation
  task automatic run_shares(int rate, int burst, int weights[NUM_CLASSES],
                            bit cross_traffic = 0, int target = PORT_EAST);
    int inputs[NUM_CLASSES] = '{PORT_WEST, PORT_SOUTH, PORT_NORTH, PORT_LOCAL};
    int dest;
    int start_flits[NUM_CLASSES];
    int start_total;
    int start_cycle;
    int window;
    real measured[NUM_CLASSES];
    real used;
    real weight_sum;
    real profile;
    int north_dest;
    int start_second;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    // a packet never turns back to its own port, so east stands in for local
    if (target == PORT_LOCAL) begin
      dest = NODE_ID;
      inputs[3] = PORT_EAST;
    end
    north_dest = (MESH_Y - 1) * MESH_X + HERE_X;
    cfg.c0_rate = RATE_W'(rate);
    cfg.c0_burst = BURST_W'(burst);
    for (int cls = 0; cls < NUM_CLASSES; cls++) cfg.class_weight[cls] = WEIGHT_W'(weights[cls]);
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int count = 0; count < 260; count++) begin
        send(fixed_packet(inputs[cls], dest, cls, MODE_OPEN, 20, count % 2));
      end
    end

    // west and south also feed north, so east is often left to the second iteration
    if (cross_traffic) begin
      for (int count = 0; count < 260; count++) begin
        send(fixed_packet(PORT_WEST, north_dest, 1, MODE_OPEN, 20, 0));
        send(fixed_packet(PORT_SOUTH, north_dest, 2, MODE_OPEN, 20, 0));
      end
    end

    wait_cycles(1500);
    start_cycle = cycle;
    start_second = cover_second_class0;
    start_total = scoreboard.port_flits[target];
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      start_flits[cls] = scoreboard.class_flits[target][cls];
    end
    window = 6000;
    wait_cycles(window);
    used = real'(scoreboard.port_flits[target] - start_total) / real'(cycle - start_cycle);
    weight_sum = 0.0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) weight_sum += real'(weights[cls]);
    profile = real'(rate) / 256.0;
    if (used < 0.95) fail($sformatf("output used %0.3f of its cycles", used));
    if (cross_traffic) begin
      require_cover("class 0 grants to east from the second iteration",
                    cover_second_class0 - start_second);
    end
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      real want;
      measured[cls] = real'(scoreboard.class_flits[target][cls] - start_flits[cls]) /
          real'(scoreboard.port_flits[target] - start_total);
      want = (used - profile) * real'(weights[cls]) / weight_sum / used;
      if (cls == 0) want += profile / used;
      $display("class %0d share %0.4f model %0.4f", cls, measured[cls], want);
      if (measured[cls] < want - 0.02 || measured[cls] > want + 0.02) begin
        fail($sformatf("class %0d share %0.4f, model %0.4f", cls, measured[cls], want));
      end
    end
    wait_delivered();
  endtask

  // west feeds east and north, south feeds east, and no output may idle while a free
  // input holds a flit for it
  task automatic run_match();
    int east_dest;
    int north_dest;
    int start_cycle;
    int start_flits[PORTS];
    int start_sent[PORTS];
    real rate[PORTS];
    real supply;
    east_dest  = HERE_Y * MESH_X + (MESH_X - 1);
    north_dest = (MESH_Y - 1) * MESH_X + HERE_X;
    for (int count = 0; count < 300; count++) begin
      send(fixed_packet(PORT_WEST, east_dest, 1, MODE_OPEN, 20, 0));
      send(fixed_packet(PORT_WEST, north_dest, 2, MODE_OPEN, 20, 0));
      send(fixed_packet(PORT_SOUTH, east_dest, 3, MODE_OPEN, 20, 0));
    end

    wait_cycles(500);
    start_cycle = cycle;
    foreach (start_flits[port]) begin
      start_flits[port] = scoreboard.port_flits[port];
      start_sent[port]  = senders[port].sent_flits;
    end
    wait_cycles(4000);

    foreach (rate[port]) begin
      rate[port] = real'(scoreboard.port_flits[port] - start_flits[port]) /
          real'(cycle - start_cycle);
    end
    supply = real'(senders[PORT_WEST].sent_flits - start_sent[PORT_WEST] +
                   senders[PORT_SOUTH].sent_flits - start_sent[PORT_SOUTH]) /
        real'(cycle - start_cycle);
    $display("east %0.3f north %0.3f flits per cycle, west and south links %0.3f",
             rate[PORT_EAST], rate[PORT_NORTH], supply);
    if (rate[PORT_EAST] < 0.95) begin
      fail($sformatf("east sent %0.3f flits per cycle with south always waiting",
                     rate[PORT_EAST]));
    end
    if (rate[PORT_EAST] + rate[PORT_NORTH] < MATCH_RATE) begin
      fail($sformatf("east and north sent %0.3f flits per cycle together, want %0.2f",
                     rate[PORT_EAST] + rate[PORT_NORTH], MATCH_RATE));
    end
    wait_delivered();
  endtask

  // class 0 within its profile passes saturated classes at once
  task automatic run_class0_light();
    int inputs[NUM_CLASSES] = '{PORT_WEST, PORT_SOUTH, PORT_NORTH, PORT_LOCAL};
    int dest;
    int prompt;
    int start;
    tb_packet light[$];
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    cfg.c0_rate = RATE_W'(64);
    cfg.c0_burst = BURST_W'(16);
    for (int cls = 1; cls < NUM_CLASSES; cls++) begin
      for (int count = 0; count < 200; count++) begin
        send(fixed_packet(inputs[cls], dest, cls, MODE_OPEN, 20, count % 2));
      end
    end
    wait_cycles(400);
    start = cycle;
    for (int count = 0; count < 150; count++) begin
      tb_packet packet;
      packet = fixed_packet(inputs[0], dest, 0, MODE_OPEN, 2, count % 2);
      packet.release_cycle = start + 16 * count;
      light.push_back(packet);
      send(packet);
    end
    wait_delivered();
    prompt = 0;
    foreach (light[index]) begin
      if (light[index].head_out_cycle - light[index].head_sent_cycle == 3) prompt++;
    end
    $display("class 0 heads through at zero-load latency: %0d of %0d", prompt, light.size());
    if (prompt < light.size() * 9 / 10) begin
      fail($sformatf("only %0d of %0d class 0 heads passed at once", prompt, light.size()));
    end
  endtask

  // heads of one class meeting at one output leave oldest first
  task automatic run_age();
    int inputs[4] = '{PORT_WEST, PORT_SOUTH, PORT_NORTH, PORT_LOCAL};
    int levels[4] = '{3, 40, 90, 250};
    int dest;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    for (int port = 0; port < PORTS; port++) receivers[port].delay_max = 2;
    for (int round = 0; round < 40; round++) begin
      tb_packet batch[$];
      int batch_level[$];
      int start;
      start = cycle + 2;
      if (round % 2 == 0) begin
        levels.shuffle();
        for (int index = 0; index < 4; index++) begin
          batch.push_back(fixed_packet(inputs[index], dest, 1, MODE_OPEN, 1 + round % 3, 0));
          batch_level.push_back(levels[index]);
        end
      end else begin
        // class 0 holds the port while the class 1 heads queue up, so the young head
        // behind the oldest packet on the west escape vc reaches the front from the buffer
        int middle[3] = '{40, 90, 150};
        middle.shuffle();
        for (int count = 0; count < 2; count++) begin
          send(fixed_packet(PORT_EAST, dest, 0, MODE_OPEN, 20, count));
        end
        start = cycle + 8;
        batch.push_back(fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 4, 1));
        batch_level.push_back(250);
        batch.push_back(fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 1, 1));
        batch_level.push_back(2);
        for (int index = 1; index < 4; index++) begin
          batch.push_back(fixed_packet(inputs[index], dest, 1, MODE_OPEN, 2, 0));
          batch_level.push_back(middle[index-1]);
        end
      end
      foreach (batch[index]) begin
        batch[index].birth = now - TIME_W'(batch_level[index] * (1 << AGE_SHIFT) + 60);
        batch[index].release_cycle = start;
        send(batch[index]);
      end
      wait_delivered();
      foreach (batch[first]) begin
        foreach (batch[second]) begin
          if (batch_level[first] > batch_level[second] &&
              batch[first].head_out_cycle > batch[second].head_out_cycle) begin
            fail($sformatf(
                 "round %0d: head of age level %0d left after level %0d",
                 round,
                 batch_level[first],
                 batch_level[second]
                 ));
          end
        end
      end
      wait_cycles(30);
    end
  endtask

  // a head with two productive ports takes the one with more free credits
  task automatic run_adaptive_credit();
    int northeast;
    int east_dest;
    int north_dest;
    northeast  = (HERE_Y + 1) * MESH_X + HERE_X + 1;
    east_dest  = HERE_Y * MESH_X + MESH_X - 1;
    north_dest = (MESH_Y - 1) * MESH_X + HERE_X;
    for (int round = 0; round < 8; round++) begin
      int busy_port;
      int busy_dest;
      int busy_input;
      int want;
      tb_packet probe;
      busy_port = (round % 2 == 0) ? PORT_EAST : PORT_NORTH;
      busy_dest = (round % 2 == 0) ? east_dest : north_dest;
      busy_input = (round % 2 == 0) ? PORT_WEST : PORT_SOUTH;
      want = (round % 2 == 0) ? PORT_NORTH : PORT_EAST;

      receivers[busy_port].hold = 1;
      send(fixed_packet(busy_input, busy_dest, 2, MODE_OPEN, 4 + round, 0));
      send(fixed_packet(busy_input, busy_dest, 3, MODE_OPEN, 4 + round, 0));
      wait_delivered();
      wait_cycles(10);
      if (receivers[busy_port].total_outstanding() == 0) fail("congestion not built");

      probe = fixed_packet(PORT_LOCAL, northeast, round % NUM_CLASSES, MODE_OPEN, 3, 0);
      send(probe);
      wait_delivered();
      if (probe.out_port != want) begin
        fail($sformatf(
             "round %0d: head took port %0d with %0d credits held there",
             round,
             probe.out_port,
             receivers[probe.out_port].total_outstanding()
             ));
      end
      receivers[busy_port].hold = 0;
      wait_credits_back();
    end
  endtask

  // ordered packets back to back on one escape vc leave without gaps
  task automatic run_escape_stream();
    int dest;
    dest = HERE_Y * MESH_X + MESH_X - 1;
    stream_port = PORT_EAST;
    stream_input = PORT_WEST;
    stream_vc = 3;
    for (int count = 0; count < 60; count++) begin
      tb_packet packet;
      packet = fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 1 + count % 3, 1);
      packet.release_cycle = cycle + 5;
      send(packet);
    end
    wait_delivered();
    for (int index = 1; index < stream_sent.size(); index++) begin
      if (stream_sent[index] != stream_sent[index-1] + 1) begin
        fail("testbench did not send the stream back to back");
        break;
      end
    end
    if (stream_cycles.size() != stream_sent.size()) fail("stream flit count");
    for (int index = 1; index < stream_cycles.size(); index++) begin
      if (stream_cycles[index] != stream_cycles[index-1] + 1) begin
        fail($sformatf(
             "gap on the escape vc between cycles %0d and %0d",
             stream_cycles[index-1],
             stream_cycles[index]
             ));
      end
    end
  endtask

  // one-flit packets every cycle on one escape vc with 3 to 16 flits buffered
  task automatic run_escape_stream_deep();
    int dest;
    dest = HERE_Y * MESH_X + MESH_X - 1;
    stream_port = PORT_EAST;
    stream_input = PORT_WEST;
    stream_vc = 3;
    for (int depth = 3; depth <= DEPTH; depth++) begin
      int release_at;
      int first;
      receivers[PORT_EAST].hold = 1;
      for (int count = 0; count < DEPTH + depth; count++) begin
        send(fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 1, 1));
      end
      wait_cycles(3 * DEPTH + depth + 20);
      if (int'(dut.gen_input[PORT_WEST].u_input.fill[3]) != depth) begin
        fail($sformatf(
             "%0d flits buffered, expected %0d",
             int'(dut.gen_input[PORT_WEST].u_input.fill[3]),
             depth
             ));
      end
      stream_cycles.delete();
      stream_sent.delete();
      release_at = cycle + 2;
      for (int count = 0; count < 40; count++) begin
        tb_packet packet;
        packet = fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 1, 1);
        packet.release_cycle = release_at;
        send(packet);
      end
      wait_cycles(1);
      receivers[PORT_EAST].hold = 0;
      wait_delivered();
      first = 0;
      for (int index = 1; index < stream_cycles.size(); index++) begin
        if (stream_cycles[index] != stream_cycles[index-1] + 1) begin
          fail($sformatf(
               "%0d buffered: gap on the escape vc between cycles %0d and %0d",
               depth,
               stream_cycles[index-1],
               stream_cycles[index]
               ));
          break;
        end
      end
      if (stream_cycles.size() != depth + 40) begin
        fail($sformatf("%0d buffered: %0d stream flits after release", depth, stream_cycles.size()
             ));
      end
      wait_credits_back();
    end
    require_cover("side RAM read data straight to the front", cover_read_to_front);
  endtask

  // flits arriving with zero to four unsent flits and a granted flit ahead: flits
  // are buffered behind a held output, and new ones arrive at every offset from
  // the release while the buffered ones leave
  task automatic run_side_offsets();
    int dest;
    dest = HERE_Y * MESH_X + MESH_X - 1;
    for (int round = 0; round < 84; round++) begin
      int ahead;
      int offset;
      int release_at;
      ahead = 1 + round % 6;
      offset = round / 6;
      receivers[PORT_EAST].hold = 1;
      for (int count = 0; count < DEPTH + ahead; count++) begin
        send(fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 1, 1));
      end
      wait_cycles(3 * DEPTH + 30);
      release_at = cycle + 1 + offset;
      for (int count = 0; count < 8; count++) begin
        tb_packet packet;
        packet = fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 1 + (count + round) % 3, 1);
        packet.release_cycle = release_at + (count % 2) * (round % 3);
        send(packet);
      end
      receivers[PORT_EAST].hold = 0;
      wait_delivered();
      wait_credits_back();
    end
    for (int unsent = 0; unsent <= 4; unsent++) begin
      require_cover($sformatf("arrival with %0d unsent and a granted flit ahead", unsent),
                    cover_arrival_behind_grant[unsent]);
    end
  endtask

  // heavy short packets on every vc, so grants of one port overlap
  task automatic run_side_heavy(int rounds, int max_len);
    for (int port = 0; port < PORTS; port++) begin
      senders[port].idle_percent = 0;
      receivers[port].delay_min  = 0;
      receivers[port].delay_max  = 6;
    end
    for (int round = 0; round < rounds; round++) begin
      for (int port = 0; port < PORTS; port++) begin
        tb_packet packet;
        packet = make_packet(port, max_len);
        packet.release_cycle = cycle;
        send(packet);
      end
    end
    wait_delivered();
  endtask

  // A west escape stream is kept at three or four unsent flits while adaptive heads from the
  // local and south ports, granted on both east and north in the first iteration,
  // accept only one, so the stream is often granted east by the second iteration.
  task automatic run_side_crowd(int rounds);
    int east_dest;
    int diagonal;
    east_dest = HERE_Y * MESH_X + MESH_X - 1;
    diagonal  = (HERE_Y + 1) * MESH_X + HERE_X + 1;
    for (int port = 0; port < PORTS; port++) receivers[port].delay_max = 2;
    senders[PORT_WEST].max_held = 4;
    for (int round = 0; round < rounds; round++) begin
      send(fixed_packet(PORT_WEST, east_dest, 1, MODE_ORDERED, 1, 1));
      send(fixed_packet((round % 2 == 0) ? PORT_LOCAL : PORT_SOUTH, diagonal, 1, MODE_OPEN, 1, 0));
    end
    wait_delivered();
  endtask

  // levels of heads that reach the front behind a grant or after a lost first request
  task automatic run_age_arrival();
    int inputs[4] = '{PORT_WEST, PORT_SOUTH, PORT_NORTH, PORT_LOCAL};
    int dest;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    for (int port = 0; port < PORTS; port++) receivers[port].delay_max = 2;
    for (int round = 0; round < 120; round++) begin
      int start;
      start = cycle + 2;
      for (int index = 0; index < 4; index++) begin
        for (int count = 0; count < 1 + (round + index) % 4; count++) begin
          tb_packet packet;
          packet = fixed_packet(inputs[index], dest, 1, MODE_ORDERED, 1, 1);
          packet.birth = now - TIME_W'($urandom_range(0, 255) * (1 << AGE_SHIFT));
          packet.release_cycle = start + (round % 3) * count;
          send(packet);
        end
      end
      wait_delivered();
      wait_cycles(5);
    end
    require_cover("head arriving behind a granted one-flit packet", cover_head_behind_sent);
    require_cover("head into an empty vc losing its first request", cover_head_lost_first);
  endtask

  // Two heads of one class meet at one output after true waits longer than the
  // level covers. The older one must leave first, as the fairness requirement asks.
  task automatic run_age_long_wait();
    int waits[5][2] = '{'{7300, 300}, '{8500, 1500}, '{18000, 4000}, '{6000, 4200}, '{6000, 4200}};
    int dest;
    int late;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    late = 0;
    for (int round = 0; round < 10; round++) begin
      tb_packet old_packet;
      tb_packet young_packet;
      int start;
      int pick;
      pick = round % 5;
      start = cycle + 2;
      old_packet = fixed_packet(round % 2 ? PORT_SOUTH : PORT_WEST, dest, 1, MODE_OPEN, 4, 0);
      young_packet = fixed_packet(round % 2 ? PORT_WEST : PORT_SOUTH, dest, 1, MODE_OPEN, 4, 0);
      old_packet.birth = now - TIME_W'(waits[pick][0]);
      young_packet.birth = now - TIME_W'(waits[pick][1]);
      old_packet.release_cycle = start;
      young_packet.release_cycle = start;
      send(old_packet);
      send(young_packet);
      wait_delivered();
      if (old_packet.head_out_cycle > young_packet.head_out_cycle) begin
        $display("round %0d: head that waited %0d cycles left after one that waited %0d",
                 round, waits[pick][0], waits[pick][1]);
        late++;
      end
      wait_cycles(30);
    end
    if (late != 0) fail($sformatf("older head left second in %0d of 10 rounds", late));
  endtask

  // Two class 1 heads queue behind a class 0 hot spot at one output, the second one
  // presented 2,000 cycles after the first. After about 7,000 cycles both must still
  // rank by age, so the first one presented leaves first.
  task automatic run_age_hot_spot();
    int flood_inputs[2] = '{PORT_LOCAL, PORT_NORTH};
    int dest;
    int late;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    late = 0;
    // The bucket starts from the reset burst, so it is filled first to keep class 0 in
    // profile for the whole hot spot.
    wait_cycles(3000);
    for (int round = 0; round < 2; round++) begin
      tb_packet first_packet;
      tb_packet second_packet;
      int start;
      start = cycle + 2;
      foreach (flood_inputs[index]) begin
        for (int count = 0; count < 180; count++) begin
          tb_packet packet;
          packet = fixed_packet(flood_inputs[index], dest, 0, MODE_OPEN, 20, 1);
          packet.release_cycle = start;
          send(packet);
        end
      end
      first_packet = fixed_packet(round ? PORT_SOUTH : PORT_WEST, dest, 1, MODE_OPEN, 4, 0);
      second_packet = fixed_packet(round ? PORT_WEST : PORT_SOUTH, dest, 1, MODE_OPEN, 4, 0);
      first_packet.release_cycle = start + 20;
      second_packet.release_cycle = start + 2020;
      first_packet.birth = TIME_W'(first_packet.release_cycle);
      second_packet.birth = TIME_W'(second_packet.release_cycle);
      send(first_packet);
      send(second_packet);
      wait_delivered();
      $display("round %0d: heads presented at %0d and %0d left at %0d and %0d", round,
               first_packet.release_cycle, second_packet.release_cycle,
               first_packet.head_out_cycle, second_packet.head_out_cycle);
      if (second_packet.head_out_cycle - second_packet.release_cycle < 4000 ||
          first_packet.head_out_cycle - first_packet.release_cycle < 6000) begin
        fail($sformatf("round %0d: the hot spot did not hold both heads", round));
      end
      if (first_packet.head_out_cycle > second_packet.head_out_cycle) late++;
      wait_cycles(30);
    end
    if (late != 0) fail($sformatf("older head left second in %0d of 2 rounds", late));
  endtask

  // A class 1 head arrives just before the zero band, at level 2047, and waits at
  // the front behind class 0 traffic until its epoch count reads 0 (round 0) or has
  // wrapped (round 1). It must still leave before a young head of the same class.
  task automatic run_age_top_hold();
    int flood_inputs[2] = '{PORT_LOCAL, PORT_NORTH};
    int flood_packets[2] = '{15, WRAP_FLOOD_PACKETS};
    int dest;
    int late;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    late = 0;
    wait_cycles(3000);
    for (int round = 0; round < 2; round++) begin
      tb_packet old_packet;
      tb_packet young_packet;
      int start;
      int old_wait;
      start = cycle + 2;
      foreach (flood_inputs[index]) begin
        for (int count = 0; count < flood_packets[round]; count++) begin
          tb_packet packet;
          packet = fixed_packet(flood_inputs[index], dest, 0, MODE_OPEN, 20, 1);
          packet.release_cycle = start;
          send(packet);
        end
      end
      old_packet = fixed_packet(round ? PORT_SOUTH : PORT_WEST, dest, 1, MODE_OPEN, 4, 0);
      young_packet = fixed_packet(round ? PORT_WEST : PORT_SOUTH, dest, 1, MODE_OPEN, 4, 0);
      old_packet.release_cycle = start + 20;
      young_packet.release_cycle = start + 400;
      old_packet.birth = now + TIME_W'(old_packet.release_cycle - cycle) - TIME_W'(TOP_ARRIVAL_AGE);
      young_packet.birth = now + TIME_W'(young_packet.release_cycle - cycle) - TIME_W'(200);
      send(old_packet);
      send(young_packet);
      wait_delivered();

      // epochs since birth when the old head left, before the 4096-epoch wrap
      old_wait = TOP_ARRIVAL_AGE + old_packet.head_out_cycle - old_packet.release_cycle;
      $display("round %0d: old head left %0d epochs after birth, %0d cycles after the young one",
               round, old_wait / 16, old_packet.head_out_cycle - young_packet.release_cycle);
      if (round == 0 && (old_wait / 16 < ZERO_FROM || old_wait / 16 >= EPOCHS)) begin
        fail("round 0: the old head did not leave inside the zero band");
      end
      if (round == 1 && old_wait / 16 < EPOCHS) begin
        fail("round 1: the old head left before its epoch count wrapped");
      end
      if (young_packet.head_out_cycle < young_packet.release_cycle + 100) begin
        fail($sformatf("round %0d: the young head was not held", round));
      end
      if (old_packet.head_out_cycle > young_packet.head_out_cycle) late++;
      wait_cycles(30);
    end
    if (late != 0) fail($sformatf("head held at level 2047 left second in %0d of 2 rounds", late));
  endtask

  // A class 1 head arrives just before the zero band and waits at the front until its
  // birth reads 0 (round 0) or has wrapped (round 1). Its flit as sent is then driven in
  // again as the head at the next router, where it must read 2047 and leave before a
  // class 1 head born 2,000 cycles before it arrived, which outranks a wrapped birth.
  task automatic run_age_top_next();
    int flood_inputs[2] = '{PORT_LOCAL, PORT_NORTH};
    int flood_packets[2] = '{15, WRAP_FLOOD_PACKETS};
    int dest;
    int late;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    late = 0;
    wait_cycles(3000);
    for (int round = 0; round < 2; round++) begin
      tb_packet old_packet;
      tb_packet next_packet;
      tb_packet young_packet;
      int next_input;
      int young_input;
      int start;
      int total_wait;
      int link_now;
      int next_level;

      // first router
      start = cycle + 2;
      foreach (flood_inputs[index]) begin
        for (int count = 0; count < flood_packets[round]; count++) begin
          tb_packet packet;
          packet = fixed_packet(flood_inputs[index], dest, 0, MODE_OPEN, 20, 1);
          packet.release_cycle = start;
          send(packet);
        end
      end
      old_packet = fixed_packet(round ? PORT_SOUTH : PORT_WEST, dest, 1, MODE_OPEN, 4, 0);
      old_packet.release_cycle = start + 20;
      old_packet.birth = now + TIME_W'(old_packet.release_cycle - cycle) - TIME_W'(TOP_ARRIVAL_AGE);
      send(old_packet);
      wait_delivered();
      link_now = (old_packet.head_out_cycle + 1) % 65536;
      if (old_packet.head_out.level != AGE_W'(AGE_TOP) ||
          int'(old_packet.head_out.birth) != ((link_now / 16 - 2047) % 4096 + 4096) % 4096) begin
        fail($sformatf("round %0d: old head left the first router with birth %0d level %0d",
                       round, old_packet.head_out.birth, old_packet.head_out.level));
      end

      // next router, the same bench driven again with the stand-in birth
      next_input = round ? PORT_SOUTH : PORT_WEST;
      young_input = round ? PORT_WEST : PORT_SOUTH;
      start = cycle + 2;
      foreach (flood_inputs[index]) begin
        for (int count = 0; count < 15; count++) begin
          tb_packet packet;
          packet = fixed_packet(flood_inputs[index], dest, 0, MODE_OPEN, 20, 1);
          packet.release_cycle = start;
          send(packet);
        end
      end
      next_packet = fixed_packet(next_input, dest, 1, MODE_OPEN, 4, 0);
      young_packet = fixed_packet(young_input, dest, 1, MODE_OPEN, 4, 0);
      next_packet.release_cycle = start + 20;
      young_packet.release_cycle = start + 40;
      next_packet.birth = TIME_W'({old_packet.head_out.birth, AGE_SHIFT'(0)});
      young_packet.birth = now + TIME_W'(young_packet.release_cycle - cycle) - TIME_W'(2000);
      send(next_packet);
      send(young_packet);
      wait_cycles(start + 200 - cycle);
      next_level = round ? int'(dut.front[PORT_SOUTH].level[2]) :
          int'(dut.front[PORT_WEST].level[2]);
      if (next_packet.head_out_cycle != -1 || young_packet.head_out_cycle != -1) begin
        fail($sformatf("round %0d: the flood did not hold both heads", round));
      end else if (next_level != 2047) begin
        fail($sformatf("round %0d: old head reads level %0d at the next input", round,
                       next_level));
      end
      wait_delivered();
      total_wait = TOP_ARRIVAL_AGE + next_packet.head_sent_cycle - old_packet.release_cycle;

      $display("round %0d: old head at the next router %0d cycles after birth, out %0d cycles %s",
               round, total_wait, next_packet.head_out_cycle - young_packet.release_cycle,
               "after the young head arrived");
      if (round == 0 && (total_wait < (ZERO_FROM - 1) * 16 || total_wait >= EPOCHS * 16)) begin
        fail("round 0: the old head did not reach the next router inside the zero band");
      end
      if (round == 1 && total_wait < EPOCHS * 16) begin
        fail("round 1: the old head reached the next router before its birth wrapped");
      end
      if (next_packet.head_out_cycle > young_packet.head_out_cycle) late++;
      wait_cycles(30);
    end
    if (late != 0) fail($sformatf("old head left the next router second in %0d of 2 rounds", late));
  endtask

  // bit errors in the side RAM word of buffered one-flit packets, alone or after an
  // error in the flit itself, which is then the only one counted
  task automatic run_ecc_side_ram();
    localparam int SIDE_B_LSB = EPOCH_W + 1;
    localparam int SIDE_A_LSB = SIDE_B_LSB + SIDE_CODE_W;
    int dest;
    int slots[$];
    check_events = 1;
    dest = HERE_Y * MESH_X + MESH_X - 1;
    for (int round = 0; round < 16; round++) begin
      tb_packet buffered[$];
      err_evt_t side_events[$];
      receivers[PORT_EAST].hold = 1;
      for (int count = 0; count < DEPTH; count++) begin
        send(fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 1, 1));
      end
      for (int position = 0; position < 10; position++) begin
        tb_packet packet;
        side_t side;
        int kind;
        int first;
        int second;
        bit flit_error;
        packet = fixed_packet(PORT_WEST, dest, 1, MODE_ORDERED, 1, 1);
        packet.birth = TIME_W'((round * 10 + position) << AGE_SHIFT);
        packet.build();
        buffered.push_back(packet);
        if (position >= 3) begin
          kind = (round + position) % 4;
          flit_error = (position % 3 == 0);
          if (flit_error) expect_error(packet, 0, INJECT_PAYLOAD_SINGLE);
          side.ftype = FLIT_HEAD_TAIL;
          side.ordered = 1'b1;
          side.route = route_at(dest, HERE_X, HERE_Y);
          first = $urandom_range(0, SIDE_CODE_W - 1);
          second = $urandom_range(0, SIDE_CODE_W - 2);
          if (second >= first) second++;
          first += (kind < 2) ? SIDE_A_LSB : SIDE_B_LSB;
          second += (kind < 2) ? SIDE_A_LSB : SIDE_B_LSB;
          slots.push_back(phk_fault_add(
                          "gen_input[2].u_input.u_side",
                          0,
                          SIDE_B_LSB + SIDE_W,
                          longint'({
                            side, flit_error, time_epoch(packet.birth)
                          }),
                          first,
                          (kind % 2 == 0) ? -1 : second
                          ));
          if (!flit_error) begin
            err_evt_t event_want;
            event_want.valid  = 1'b1;
            event_want.kind   = (kind % 2 == 0) ? ERR_ECC_SINGLE : ERR_HDR_COPY;
            event_want.detail = DETAIL_W'({PORT_W'(PORT_WEST), VC_W'(3)});
            side_events.push_back(event_want);
            if (kind % 2 == 0) expect_total[CNT_ECC_CORRECTED]++;
            else expect_total[CNT_HDR_REPAIRS]++;
          end
        end
        scoreboard.add(packet);
        senders[PORT_WEST].add(packet);
      end
      wait_cycles(4 * DEPTH + 40);
      foreach (side_events[index]) expect_events.push_back(side_events[index]);
      receivers[PORT_EAST].hold = 0;
      wait_delivered();
      wait_credits_back();
      foreach (slots[index]) begin
        if (slots[index] < 0 || phk_fault_was_applied(slots[index]) == 0) begin
          fail($sformatf("round %0d: side RAM fault %0d never written", round, index));
        end
      end
      slots.delete();
    end
  endtask

  // Single and double errors written into the west input buffer, in either copy of the
  // control word and of the header, are found when the flit is read. Other ports carry
  // clean traffic.
  task automatic run_ecc_buffer();
    inject_e kinds[8] = '{
        INJECT_CTRL_SINGLE,
        INJECT_CTRL_B_SINGLE,
        INJECT_CTRL_A_DOUBLE,
        INJECT_CTRL_B_DOUBLE,
        INJECT_HDR_SINGLE,
        INJECT_HDR_B_SINGLE,
        INJECT_HDR_A_DOUBLE,
        INJECT_HDR_B_DOUBLE
    };
    int faults;
    check_events = 1;
    faults = 0;
    for (int port = 0; port < PORTS; port++) begin
      senders[port].idle_percent = 20;
      receivers[port].delay_min  = 0;
      receivers[port].delay_max  = 12;
    end
    for (int round = 0; round < 64; round++) begin
      int slots[$];
      for (int port = 0; port < PORTS; port++) begin
        tb_packet packet;
        packet = make_packet(port, 8);
        packet.build();
        if (port == PORT_WEST) begin
          for (int index = 0; index < int'(packet.len) && slots.size() < 3; index++) begin
            inject_e kind;
            if ($urandom_range(0, 99) >= 50) continue;
            // headers are checked on heads only
            kind = kinds[(index == 0) ? $urandom_range(0, 7) : $urandom_range(0, 3)];
            slots.push_back(add_buffer_fault(packet, index, kind));
            faults++;
          end
        end
        scoreboard.add(packet);
        senders[port].add(packet);
      end
      wait_delivered();
      foreach (slots[index]) begin
        if (slots[index] < 0 || phk_fault_was_applied(slots[index]) == 0) begin
          fail($sformatf("round %0d: buffer fault %0d never written", round, index));
        end
      end
    end
    if (faults == 0) fail("no error injected");
  endtask

  function automatic int escape_fill(int port);
    case (port)
      PORT_EAST:  return int'(dut.gen_input[PORT_EAST].u_input.fill[3]);
      PORT_WEST:  return int'(dut.gen_input[PORT_WEST].u_input.fill[3]);
      PORT_NORTH: return int'(dut.gen_input[PORT_NORTH].u_input.fill[3]);
      PORT_SOUTH: return int'(dut.gen_input[PORT_SOUTH].u_input.fill[3]);
      default:    return int'(dut.gen_input[PORT_LOCAL].u_input.fill[3]);
    endcase
  endfunction

  // Four escape streams of one-flit packets are released together from full buffers,
  // with single errors in the buffer and side RAM words of some buffered flits and on
  // every flit arriving behind them, so more corrected errors meet in one cycle than
  // one increment carries.
  task automatic run_ecc_burst();
    localparam int SIDE_B_LSB = EPOCH_W + 1;
    int inputs[4] = '{PORT_WEST, PORT_EAST, PORT_SOUTH, PORT_NORTH};
    int dests[4];
    int slots[$];
    dests = '{
        HERE_Y * MESH_X + MESH_X - 1,
        HERE_Y * MESH_X,
        (MESH_Y - 1) * MESH_X + HERE_X,
        HERE_X
    };
    foreach (dests[stream]) receivers[xy_port_of(dests[stream])].hold = 1;
    foreach (inputs[stream]) begin
      for (int count = 0; count < 2 * DEPTH; count++) begin
        tb_packet packet;
        side_t side;
        packet = fixed_packet(inputs[stream], dests[stream], 1, MODE_ORDERED, 1, 1);
        packet.birth = TIME_W'((stream * 2 * DEPTH + count) << AGE_SHIFT);
        packet.build();
        if (count == DEPTH + 6 || count == DEPTH + 7) begin
          slots.push_back(add_buffer_fault(packet, 0, INJECT_CTRL_B_SINGLE));
        end
        if (count == DEPTH + 10 || count == DEPTH + 11) begin
          side.ftype = FLIT_HEAD_TAIL;
          side.ordered = 1'b1;
          side.route = route_at(dests[stream], HERE_X, HERE_Y);
          slots.push_back(phk_fault_add(
                          $sformatf("gen_input[%0d].u_input.u_side", inputs[stream]),
                          0,
                          SIDE_B_LSB + SIDE_W,
                          longint'({side, 1'b0, time_epoch(packet.birth)}),
                          SIDE_B_LSB + $urandom_range(0, SIDE_CODE_W - 1),
                          -1
                          ));
          expect_total[CNT_ECC_CORRECTED]++;
        end
        scoreboard.add(packet);
        senders[inputs[stream]].add(packet);
      end
    end
    wait_cycles(6 * DEPTH + 40);
    foreach (inputs[stream]) begin
      if (escape_fill(inputs[stream]) != DEPTH) begin
        fail($sformatf("input %0d holds %0d flits, expected %0d", inputs[stream],
                       escape_fill(inputs[stream]), DEPTH));
      end
    end

    foreach (inputs[stream]) begin
      for (int count = 0; count < 40; count++) begin
        tb_packet packet;
        packet = fixed_packet(inputs[stream], dests[stream], 1, MODE_ORDERED, 1, 1);
        packet.build();
        expect_error(packet, 0, INJECT_PAYLOAD_SINGLE);
        scoreboard.add(packet);
        senders[inputs[stream]].add(packet);
      end
    end
    foreach (dests[stream]) receivers[xy_port_of(dests[stream])].hold = 0;
    wait_delivered();
    foreach (slots[index]) begin
      if (slots[index] < 0 || phk_fault_was_applied(slots[index]) == 0) begin
        fail($sformatf("fault %0d never written", index));
      end
    end
    $display("most corrected errors in one cycle: %0d", corrected_peak);
    if (corrected_peak <= 7) begin
      fail($sformatf("at most %0d corrected errors met in one cycle", corrected_peak));
    end
  endtask

  // The local source sends heads right behind tails on the adaptive vc of class 1, often
  // with one credit and some behind error tails, while slow credits on east and north
  // keep its packets queued, so later heads leave on the other productive port or on
  // the escape vc.
  task automatic run_local_follow();
    tb_packet local_packets[$];
    int east_dest;
    int diagonal;
    int on_escape;
    int on_north;
    east_dest = HERE_Y * MESH_X + MESH_X - 1;
    diagonal  = (HERE_Y + 1) * MESH_X + HERE_X + 1;
    for (int port = 0; port < PORTS; port++) begin
      receivers[port].delay_min = 4;
      receivers[port].delay_max = 40;
    end
    for (int count = 0; count < 600; count++) begin
      tb_packet packet;
      packet = fixed_packet(PORT_LOCAL, (count % 3 == 0) ? east_dest : diagonal,
                            (count % 7 == 0) ? 0 : 1, MODE_OPEN, $urandom_range(1, 4), 0);
      packet.error_tail = count % 5 == 2;
      send(packet);
      local_packets.push_back(packet);
      if (count % 4 == 0) send(fixed_packet(PORT_WEST, east_dest, 1, MODE_OPEN, 3, 0));
    end
    wait_delivered();
    on_escape = 0;
    on_north  = 0;
    foreach (local_packets[index]) begin
      if (local_packets[index].out_vc % 2 == 1) on_escape++;
      if (local_packets[index].out_port == PORT_NORTH) on_north++;
    end
    require_cover("local head sent in the cycle after the tail on its adaptive vc",
                  senders[PORT_LOCAL].heads_behind_tail);
    require_cover("local head sent on the last credit of its adaptive vc",
                  senders[PORT_LOCAL].heads_on_one_credit);
    require_cover("local head arriving behind a buffered flit of its adaptive vc",
                  cover_local_head_queued);
    require_cover("local head arriving as the flit ahead of it is granted",
                  cover_local_head_at_grant);
    require_cover("local adaptive vc packet leaving on an escape vc", on_escape);
    require_cover("local adaptive vc packet leaving north", on_north);
  endtask

  // zero-load latency from the upstream output register to ours
  task automatic run_latency();
    for (int port = 0; port < PORTS; port++) begin
      for (int count = 0; count < 24; count++) begin
        tb_packet packet;
        packet = make_packet(port, 6);
        send(packet);
        wait_delivered();
        if (packet.head_out_cycle - packet.head_sent_cycle != 3) begin
          fail($sformatf(
               "port %0d to %0d: head latency %0d cycles",
               port,
               packet.out_port,
               packet.head_out_cycle - packet.head_sent_cycle
               ));
        end
        wait_cycles(30);
      end
    end
  endtask

  // An 8-flit class 1 packet arrives just before the zero band, and its head waits at
  // level 2047 behind class 0 traffic until the birth reads 0 (round 0) or has wrapped
  // (round 1). A young 8-flit packet of class 1 then shares the east port on the other
  // output vc. The old packet must still go first, body included.
  task automatic run_age_top_body();
    int flood_inputs[2] = '{PORT_LOCAL, PORT_NORTH};
    int flood_packets[2] = '{15, WRAP_FLOOD_PACKETS};
    int dest;
    int late;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    late = 0;
    wait_cycles(3000);
    for (int round = 0; round < 2; round++) begin
      tb_packet old_packet;
      tb_packet young_packet;
      int start;
      int old_tail;
      int young_tail;
      int body_level;
      int young_between;
      start = cycle + 2;
      foreach (flood_inputs[index]) begin
        for (int count = 0; count < flood_packets[round]; count++) begin
          tb_packet packet;
          packet = fixed_packet(flood_inputs[index], dest, 0, MODE_OPEN, 20, 1);
          packet.release_cycle = start;
          send(packet);
        end
      end
      old_packet = fixed_packet(round ? PORT_SOUTH : PORT_WEST, dest, 1, MODE_OPEN, 8, 0);
      young_packet = fixed_packet(round ? PORT_WEST : PORT_SOUTH, dest, 1, MODE_OPEN, 8, 0);
      old_packet.release_cycle = start + 20;
      young_packet.release_cycle = start + 400;
      old_packet.birth = now + TIME_W'(old_packet.release_cycle - cycle) - TIME_W'(TOP_ARRIVAL_AGE);
      young_packet.birth = now + TIME_W'(young_packet.release_cycle - cycle) - TIME_W'(200);
      send(old_packet);
      send(young_packet);

      // tails and the level of the first old body flit at its front
      old_tail = -1;
      young_tail = -1;
      body_level = -1;
      young_between = 0;
      while (old_tail < 0 || young_tail < 0) begin
        @(posedge clk);
        if (cycle > CYCLE_LIMIT) $fatal(1, "TEST FAILED: cycle limit reached");
        if (body_level < 0 && old_packet.head_out_cycle != -1 && old_packet.received < 8) begin
          if (round == 0 && dut.front[PORT_WEST].valid[2]) begin
            body_level = int'(dut.front[PORT_WEST].level[2]);
          end
          if (round == 1 && dut.front[PORT_SOUTH].valid[2]) begin
            body_level = int'(dut.front[PORT_SOUTH].level[2]);
          end
        end
        if (old_tail < 0 && old_packet.received == 8) old_tail = cycle;
        if (young_tail < 0 && young_packet.received == 8) young_tail = cycle;
        if (old_packet.head_out_cycle != -1 && old_tail < 0 && out_valid[PORT_EAST] &&
            int'(out_flit[PORT_EAST].payload[31:0]) == young_packet.id) begin
          young_between++;
        end
      end
      wait_delivered();

      $display("round %0d: old head out %0d, tail %0d, body level %0d; young head out %0d, %s",
               round, old_packet.head_out_cycle, old_tail, body_level,
               young_packet.head_out_cycle, $sformatf(
               "tail %0d, %0d young flits inside the old packet", young_tail, young_between));
      if (young_packet.head_out_cycle < young_packet.release_cycle + 100) begin
        fail($sformatf("round %0d: the young head was not held", round));
      end
      if (old_packet.head_out_cycle > young_packet.head_out_cycle) begin
        fail($sformatf("round %0d: the old head left second", round));
      end
      if (old_tail > young_tail) late++;
      wait_cycles(30);
    end
    if (late != 0) fail($sformatf("old packet finished second in %0d of 2 rounds", late));
  endtask

  // A class 1 ordered head arrives on the west escape vc behind the last flits of a packet
  // whose north output has no credits, and north is released some epochs after its link
  // cycle. The head then meets a younger class 1 head at the east port. Rounds 0 and 1
  // arrive at level 2047 with the stand-in birth behind 4 flits, so that the head waits
  // in the side RAM until its birth reads 0 or has wrapped. Round 2 waits behind 2 flits
  // in the side registers, and round 3 arrives at level 1500 and wraps once in the RAM.
  // The waiting head must read 2047 at its front and leave first.
  task automatic run_age_top_escape();
    int flood_inputs[2] = '{PORT_LOCAL, PORT_NORTH};
    int ahead[4] = '{4, 4, 2, 4};
    int arrival[4] = '{2047, 2047, 2047, 1500};
    int behind[4] = '{2030, 2100, 2100, 3000};
    int young_age[4] = '{5000, 5000, 5000, 20000};
    int east;
    int north;
    east = HERE_Y * MESH_X + (MESH_X - 1);
    north = (MESH_Y - 1) * MESH_X + HERE_X;
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    senders[PORT_WEST].idle_percent = 0;
    wait_cycles(3000);
    for (int round = 0; round < 4; round++) begin
      tb_packet blocker;
      tb_packet top_packet;
      tb_packet young_packet;
      int start;
      int release_north;
      int link_cycle;
      logic [TIME_W-1:0] link_now;
      int top_level;
      int young_level;

      // The blocker fills the 16 north credits and leaves its last flits in the west
      // buffer. The head is released once the blocker is sent, so its link cycle is known.
      receivers[PORT_NORTH].hold = 1;
      start = cycle + 2;
      blocker = fixed_packet(PORT_WEST, north, 1, MODE_ORDERED, DEPTH + ahead[round], 1);
      blocker.release_cycle = start;
      send(blocker);
      top_packet = fixed_packet(PORT_WEST, east, 1, MODE_ORDERED, 4, 1);
      top_packet.release_cycle = start + 80;
      top_packet.birth = now + TIME_W'(top_packet.release_cycle + 1 - cycle) -
          TIME_W'(arrival[round] * 16);
      send(top_packet);
      wait_cycles(top_packet.release_cycle + 20 - cycle);
      link_cycle = top_packet.head_sent_cycle + 1;
      link_now = now + TIME_W'(link_cycle - cycle);
      if (top_packet.head_sent_cycle == -1 || top_packet.head_out_cycle != -1 ||
          blocker.received != DEPTH) begin
        fail($sformatf("round %0d: the head is not queued behind %0d blocker flits", round,
                       ahead[round]));
      end
      if (rule_level(int'(link_now), int'(time_epoch(top_packet.birth))) != arrival[round] ||
          (arrival[round] == 2047 && int'(time_epoch(top_packet.birth)) !=
           ((int'(link_now) / 16 - 2047) % 4096 + 4096) % 4096)) begin
        fail($sformatf("round %0d: the head arrived at level %0d, not %0d", round,
                       rule_level(int'(link_now), int'(time_epoch(top_packet.birth))),
                       arrival[round]));
      end
      release_north = link_cycle + behind[round] * 16;

      // class 0 on east holds the young head until the waiting head is at its front
      wait_cycles(release_north - 1000 - cycle);
      start = cycle + 2;
      foreach (flood_inputs[index]) begin
        for (int count = 0; count < 60; count++) begin
          tb_packet packet;
          packet = fixed_packet(flood_inputs[index], east, 0, MODE_OPEN, 20, 1);
          packet.release_cycle = start;
          send(packet);
        end
      end
      young_packet = fixed_packet(PORT_SOUTH, east, 1, MODE_OPEN, 4, 0);
      young_packet.release_cycle = start + 20;
      young_packet.birth = now + TIME_W'(young_packet.release_cycle - cycle) -
          TIME_W'(young_age[round]);
      send(young_packet);

      wait_cycles(release_north - cycle);
      receivers[PORT_NORTH].hold = 0;
      wait_cycles(60);
      top_level = int'(dut.front[PORT_WEST].level[3]);
      young_level = int'(dut.front[PORT_SOUTH].level[2]);
      if (top_packet.head_out_cycle != -1 || young_packet.head_out_cycle != -1 ||
          !dut.front[PORT_WEST].valid[3] || !dut.front[PORT_SOUTH].valid[2] ||
          !dut.front[PORT_WEST].head[3]) begin
        fail($sformatf("round %0d: the two heads were not both waiting at their fronts", round));
      end
      wait_delivered();

      $display("round %0d: head arrived at %0d, %0d epochs behind %0d flits, %s", round,
               arrival[round], behind[round], ahead[round],
               $sformatf("levels %0d and %0d, heads out at %0d and %0d", top_level, young_level,
                         top_packet.head_out_cycle, young_packet.head_out_cycle));
      if (top_level != 2047) begin
        fail($sformatf("round %0d: the waiting head reads %0d at its front", round, top_level));
      end
      if (young_level >= 2047 || young_level <= 300) begin
        fail($sformatf("round %0d: the young head reads %0d", round, young_level));
      end
      if (top_packet.head_out_cycle > young_packet.head_out_cycle) begin
        fail($sformatf("round %0d: the waiting head left after the young head", round));
      end
      wait_cycles(30);
    end
  endtask

  // One round of an ordered class 1 head that waits on the west escape vc. The head
  // arrives at the given level behind the last ahead flits of a packet whose north output
  // has no credits, and north is released behind epochs after its link cycle. The east
  // escape vc of class 1 has no credits either, so a younger ordered head from south waits
  // at its front as well, and east is released once both heads are at their fronts. With
  // late_epoch set the head arrives in the last cycle of an epoch with 4,063 epochs on its own
  // birth, so it reads 2047 on the link and would read 0 one cycle later.
  task automatic age_escape_round(int round, int ahead, int arrival, bit late_epoch, int behind,
                                  int young_age);
    tb_packet filler;
    tb_packet blocker;
    tb_packet top_packet;
    tb_packet young_packet;
    int east;
    int north;
    int start;
    int offset;
    int link_cycle;
    int release_north;
    int raw;
    int expected;
    int top_level;
    int young_level;
    logic [TIME_W-1:0] link_now;
    string how;
    east = HERE_Y * MESH_X + (MESH_X - 1);
    north = (MESH_Y - 1) * MESH_X + HERE_X;

    // filler takes every east credit, blocker every north credit
    receivers[PORT_NORTH].hold = 1;
    receivers[PORT_EAST].hold = 1;
    start = cycle + 2;
    filler = fixed_packet(PORT_LOCAL, east, 1, MODE_ORDERED, DEPTH, 1);
    filler.release_cycle = start;
    send(filler);
    blocker = fixed_packet(PORT_WEST, north, 1, MODE_ORDERED, DEPTH + ahead, 1);
    blocker.release_cycle = start;
    send(blocker);

    top_packet = fixed_packet(PORT_WEST, east, 1, MODE_ORDERED, 4, 1);
    top_packet.release_cycle = start + 80;
    link_now = now + TIME_W'(top_packet.release_cycle + 1 - cycle);
    if (late_epoch) begin
      offset = (15 - int'(link_now) % 16 + 16) % 16;
      top_packet.release_cycle += offset;
      link_now += TIME_W'(offset);
      top_packet.birth = link_now - TIME_W'((ZERO_FROM - 1) * 16);
    end else begin
      top_packet.birth = link_now - TIME_W'(arrival * 16);
    end
    send(top_packet);
    wait_cycles(top_packet.release_cycle + 20 - cycle);
    link_cycle = top_packet.release_cycle + 1;
    if (top_packet.head_sent_cycle != top_packet.release_cycle || top_packet.head_out_cycle != -1 ||
        blocker.received != DEPTH || filler.received != DEPTH) begin
      fail($sformatf("round %0d: the head is not queued behind %0d blocker flits", round, ahead));
    end
    if (rule_level(int'(link_now), int'(time_epoch(top_packet.birth))) != (late_epoch ? 2047 : arrival) ||
        (late_epoch && (int'(link_now) % 16 != 15 ||
                  ((int'(link_now) / 16 - int'(time_epoch(top_packet.birth))) % 4096 + 4096) %
                  4096 != ZERO_FROM - 1))) begin
      fail($sformatf("round %0d: the head arrived at level %0d", round,
                     rule_level(int'(link_now), int'(time_epoch(top_packet.birth)))));
    end
    release_north = link_cycle + behind * 16;

    wait_cycles(release_north - 1000 - cycle);
    young_packet = fixed_packet(PORT_SOUTH, east, 1, MODE_ORDERED, 4, 1);
    young_packet.release_cycle = cycle + 2;
    young_packet.birth = now + TIME_W'(2) - TIME_W'(young_age);
    send(young_packet);

    wait_cycles(release_north - cycle);
    receivers[PORT_NORTH].hold = 0;
    wait_cycles(60);

    // The level the head must read at its front. Only a head that arrived below 2047 and
    // left the side RAM past its limit takes its level from the birth.
    raw = ((int'(now) / 16 - int'(time_epoch(top_packet.birth))) % 4096 + 4096) % 4096;
    if (late_epoch || arrival == 2047 || ahead < 3) begin
      expected = 2047;
    end else if (arrival >= 1024) begin
      expected = (raw < 1024 || raw >= ZERO_FROM) ? 2047 : rule_level(int'(now),
                                                                int'(time_epoch(top_packet.birth)));
    end else begin
      expected = rule_level(int'(now), int'(time_epoch(top_packet.birth)));
    end
    top_level = int'(dut.front[PORT_WEST].level[3]);
    young_level = int'(dut.front[PORT_SOUTH].level[3]);
    if (top_packet.head_out_cycle != -1 || young_packet.head_out_cycle != -1 ||
        !dut.front[PORT_WEST].valid[3] || !dut.front[PORT_WEST].head[3] ||
        !dut.front[PORT_SOUTH].valid[3] || !dut.front[PORT_SOUTH].head[3]) begin
      fail($sformatf("round %0d: the two heads were not both waiting at their fronts", round));
    end
    // nothing has left since the blocker, so the stall watch starts once the heads are out
    receivers[PORT_EAST].hold = 0;
    wait_cycles(100);
    wait_delivered();

    how = late_epoch ? $sformatf("2047 from %0d epochs", ZERO_FROM - 1) : $sformatf("%0d", arrival);
    $display("round %0d: arrived at %s, %0d epochs behind %0d flits, %s", round, how, behind,
             ahead,
             $sformatf("levels %0d (rule %0d, birth reads %0d) and %0d, heads out at %0d and %0d",
                       top_level, expected, raw, young_level, top_packet.head_out_cycle,
                       young_packet.head_out_cycle));
    if (top_level != expected) begin
      fail($sformatf("round %0d: the waiting head reads %0d at its front, not %0d", round,
                     top_level, expected));
    end
    if (young_level >= 2047 || young_level <= 300) begin
      fail($sformatf("round %0d: the young head reads %0d", round, young_level));
    end
    if ((expected > young_level) != (top_packet.head_out_cycle < young_packet.head_out_cycle)) begin
      how = (expected > young_level) ? "after" : "before";
      fail($sformatf("round %0d: the head at level %0d left %s the head at %0d", round,
                     top_level, how, young_level));
    end
    wait_cycles(30);
  endtask

  // a head that arrives at 2047 with the stand-in, 1 to 4 places behind its front
  task automatic run_age_escape_place();
    wait_cycles(3000);
    for (int round = 0; round < 4; round++) age_escape_round(round, round + 1, 2047, 0, 2100, 5000);
  endtask

  // heads that arrive at 1023, on both sides of the limit at the start of the zero band
  task automatic run_age_escape_limit();
    int ahead[4] = '{4, 4, 2, 3};
    int limit = ZERO_FROM - 1023;
    int behind[4] = '{limit - 41, limit + 19, limit + 59, limit + 59};
    wait_cycles(3000);
    for (int round = 0; round < 4; round++) begin
      age_escape_round(round, ahead[round], 1023, 0, behind[round], 5000);
    end
  endtask

  // heads that arrive at 1024 or more, on both sides of the 5,120-epoch limit
  task automatic run_age_escape_limit_high();
    int arrival[3] = '{1024, 2046, 2046};
    int behind[3] = '{3100, 3000, 3100};
    wait_cycles(3000);
    for (int round = 0; round < 3; round++) begin
      age_escape_round(round, 4, arrival[round], 0, behind[round], 5000);
    end
  endtask

  // a head that reads 2047 on the link from its own birth, one epoch before the zero band
  task automatic run_age_top_edge();
    wait_cycles(3000);
    for (int round = 0; round < 5; round++) age_escape_round(round, round, 2047, 1, 1000, 5000);
  endtask

  // A head arrives three places behind its front, and the flit in front of it is granted in
  // the cycles around the one in which its age reaches its limit. The head must misread only
  // when it is still three places back in that cycle. Round 0 is well before the limit and
  // measures the cycles from the north release to the grant.
  task automatic age_escape_boundary(int arrival, int limit_steps, int offsets[$]);
    int east;
    int north;
    int latency;
    east = HERE_Y * MESH_X + (MESH_X - 1);
    north = (MESH_Y - 1) * MESH_X + HERE_X;
    latency = 2;
    wait_cycles(3000);
    for (int round = 0; round < offsets.size(); round++) begin
      tb_packet filler;
      tb_packet blocker;
      tb_packet top_packet;
      int start;
      int link_cycle;
      int limit_cycle;
      int release_north;
      int grant_cycle;
      int grant_now;
      int place_raw;
      int birth_epoch;
      int expected;
      int top_level;
      logic [TIME_W-1:0] link_now;

      receivers[PORT_NORTH].hold = 1;
      receivers[PORT_EAST].hold = 1;
      start = cycle + 2;
      filler = fixed_packet(PORT_LOCAL, east, 1, MODE_ORDERED, DEPTH, 1);
      filler.release_cycle = start;
      send(filler);
      blocker = fixed_packet(PORT_WEST, north, 1, MODE_ORDERED, DEPTH + 3, 1);
      blocker.release_cycle = start;
      send(blocker);
      top_packet = fixed_packet(PORT_WEST, east, 1, MODE_ORDERED, 4, 1);
      top_packet.release_cycle = start + 80;
      link_now = now + TIME_W'(top_packet.release_cycle + 1 - cycle);
      top_packet.birth = link_now - TIME_W'(arrival * 16);
      birth_epoch = int'(time_epoch(top_packet.birth));
      send(top_packet);
      wait_cycles(top_packet.release_cycle + 20 - cycle);
      link_cycle = top_packet.release_cycle + 1;
      if (top_packet.head_sent_cycle != top_packet.release_cycle ||
          top_packet.head_out_cycle != -1 || blocker.received != DEPTH ||
          rule_level(int'(link_now), birth_epoch) != arrival) begin
        fail($sformatf("round %0d: the head is not queued at level %0d behind 3 flits", round,
                       arrival));
      end

      // first cycle at the limit, and the north release that puts the grant before it
      limit_cycle = link_cycle + (int'(link_now) / 16 + limit_steps) * 16 - int'(link_now);
      release_north = limit_cycle + offsets[round] - 1 - latency;
      wait_cycles(release_north - cycle);
      receivers[PORT_NORTH].hold = 0;
      grant_cycle = -1;
      for (int count = 0; count < 40 && grant_cycle < 0; count++) begin
        @(posedge clk);
        if (dut.gen_input[PORT_WEST].u_input.sent[3]) begin
          grant_cycle = cycle;
          grant_now = int'(now);
        end
      end
      if (grant_cycle < 0) begin
        fail($sformatf("round %0d: the front of the west escape vc was never granted", round));
        grant_now = int'(now);
      end
      if (round == 0) latency = grant_cycle - release_north;

      // The birth reading in the first cycle at two places behind the front. A head that
      // arrived at 1024 or more has wrapped once by then, so it misreads below the band.
      place_raw = (((grant_now + 1) % 65536 / 16 - birth_epoch) % 4096 + 4096) % 4096;
      wait_cycles(60);
      if (arrival < 1024) expected = (place_raw >= ZERO_FROM) ? rule_level(int'(now), birth_epoch) : 2047;
      else expected = (place_raw >= 1024 && place_raw < ZERO_FROM) ? rule_level(int'(now), birth_epoch) :
          2047;
      top_level = int'(dut.front[PORT_WEST].level[3]);
      if (top_packet.head_out_cycle != -1 || !dut.front[PORT_WEST].valid[3] ||
          !dut.front[PORT_WEST].head[3]) begin
        fail($sformatf("round %0d: the head is not waiting at its front", round));
      end
      $display("round %0d: two places back %0d cycles from the limit, birth reads %0d, %s", round,
               grant_cycle + 1 - limit_cycle, place_raw,
               $sformatf("front level %0d, rule %0d", top_level, expected));
      if (top_level != expected) begin
        fail($sformatf("round %0d: the head reads %0d at its front, not %0d", round, top_level,
                       expected));
      end
      receivers[PORT_EAST].hold = 0;
      wait_cycles(100);
      wait_delivered();
      wait_cycles(30);
    end
  endtask

  // arrival at 1023, limit at the start of the zero band
  task automatic run_age_escape_boundary();
    age_escape_boundary(1023, ZERO_FROM - 1023, '{-40, -3, -2, -1, 0, 1});
  endtask

  // arrival at 1024, limit 5,120 epochs, 4,096 epoch steps after the link cycle
  task automatic run_age_escape_boundary_high();
    age_escape_boundary(1024, 4096, '{-40, -2, -1, 0, 1});
  endtask

  // Class 1 heads queue behind a class 0 flood at east: an old head, a head born in the
  // present, a head whose birth leads the clock by lead epochs, on the adaptive or the escape
  // vc, and a young head released shortly before the flood ends. The flood outlasts the lead,
  // so the leading head must read 0 while its birth is ahead, age from the birth once the clock
  // has passed it, and leave between the present head and the young one. A lead beyond the
  // band reads as old and leaves first.
  task automatic age_future_round(int round, int lead, bit on_escape);
    int flood_inputs[2] = '{PORT_LOCAL, PORT_NORTH};
    int head_inputs[2] = '{PORT_SOUTH, PORT_NORTH};
    int dest;
    int flood_packets;
    int start;
    int flood_end;
    int old_age;
    int ahead_level;
    int late_level;
    int ahead_rule;
    int late_rule;
    bit in_band;
    tb_packet old_packet;
    tb_packet present_packet;
    tb_packet lead_packet;
    tb_packet young_packet;
    dest = HERE_Y * MESH_X + (MESH_X - 1);
    in_band = lead <= BAND_EPOCHS;
    old_age = 100;
    flood_packets = ((lead + 40) * 16) / 40 + 1;
    head_inputs.shuffle();

    start = cycle + 2;
    foreach (flood_inputs[index]) begin
      for (int count = 0; count < flood_packets; count++) begin
        tb_packet packet;
        packet = fixed_packet(flood_inputs[index], dest, 0, MODE_OPEN, 20, 1);
        packet.release_cycle = start;
        send(packet);
      end
    end
    flood_end = start + 2 * flood_packets * 20;

    // births relative to the link cycle of the heads
    old_packet = fixed_packet(head_inputs[0], dest, 1, MODE_OPEN, 2, 0);
    present_packet = fixed_packet(head_inputs[1], dest, 1, MODE_OPEN, 2, 0);
    lead_packet = fixed_packet(PORT_WEST, dest, 1, on_escape ? MODE_ORDERED : MODE_OPEN, 2,
                               on_escape);
    young_packet = fixed_packet(PORT_LOCAL, dest, 1, MODE_OPEN, 2, 0);
    old_packet.release_cycle = start + 20;
    present_packet.release_cycle = start + 20;
    lead_packet.release_cycle = start + 20;
    young_packet.release_cycle = flood_end - 160;
    old_packet.birth = now + TIME_W'(start + 21 - cycle) - TIME_W'(old_age * 16);
    present_packet.birth = now + TIME_W'(start + 21 - cycle);
    lead_packet.birth = now + TIME_W'(start + 21 - cycle) + TIME_W'(lead * 16);
    young_packet.birth = now + TIME_W'(young_packet.release_cycle + 1 - cycle);
    send(old_packet);
    send(present_packet);
    send(lead_packet);
    send(young_packet);

    // front level while the birth is ahead, then once the clock has passed it
    wait_cycles(start + 40 - cycle);
    if (lead_packet.head_sent_cycle != lead_packet.release_cycle) begin
      fail($sformatf("round %0d: the leading head was not sent at its release", round));
    end
    while (now % 16 != 8) wait_cycles(1);
    ahead_level = int'(dut.front[PORT_WEST].level[2+on_escape]);
    ahead_rule = rule_level(int'(now), int'(time_epoch(lead_packet.birth)));
    wait_cycles(flood_end - 240 - cycle);
    while (now % 16 != 8) wait_cycles(1);
    late_level = int'(dut.front[PORT_WEST].level[2+on_escape]);
    late_rule = rule_level(int'(now), int'(time_epoch(lead_packet.birth)));
    if (old_packet.head_out_cycle != -1 || present_packet.head_out_cycle != -1 ||
        lead_packet.head_out_cycle != -1 || !dut.front[PORT_WEST].valid[2+on_escape]) begin
      fail($sformatf("round %0d: the flood did not hold the heads at their fronts", round));
    end
    wait_delivered();

    $display("round %0d: lead %0d epochs on the %s vc, front level %0d then %0d (rule %0d, %0d), %s",
             round, lead, on_escape ? "escape" : "adaptive", ahead_level, late_level, ahead_rule,
             late_rule, $sformatf("heads out old %0d present %0d lead %0d young %0d",
             old_packet.head_out_cycle, present_packet.head_out_cycle,
             lead_packet.head_out_cycle, young_packet.head_out_cycle));
    if (in_band) begin
      // the first reading falls 2 to 3 epochs after the release
      if ((lead > 3 && ahead_rule != 0) || late_rule == 0 || late_rule >= 2047) begin
        fail($sformatf("round %0d: the flood does not cover the lead", round));
      end
      if (ahead_level != ahead_rule) begin
        fail($sformatf("round %0d: a birth %0d epochs ahead reads %0d, not %0d", round, lead,
                       ahead_level, ahead_rule));
      end
      if (late_level != late_rule) begin
        fail($sformatf("round %0d: the passed birth reads %0d, not %0d", round, late_level,
                       late_rule));
      end
      if (!(old_packet.head_out_cycle < present_packet.head_out_cycle &&
            present_packet.head_out_cycle < lead_packet.head_out_cycle &&
            lead_packet.head_out_cycle < young_packet.head_out_cycle)) begin
        fail($sformatf("round %0d: heads left out of age order", round));
      end
    end else begin
      if (ahead_level != 2047 || late_level != 2047) begin
        fail($sformatf("round %0d: a birth %0d epochs ahead reads %0d and %0d, not as old", round,
                       lead, ahead_level, late_level));
      end
      if (lead_packet.head_out_cycle > old_packet.head_out_cycle) begin
        fail($sformatf("round %0d: a birth outside the band left after the old head", round));
      end
    end
    wait_cycles(30);
  endtask

  task automatic run_age_future();
    int leads[5] = '{1, 93, 127, BAND_EPOCHS, BAND_EPOCHS + 1};
    cfg.c0_rate = RATE_W'(255);
    cfg.c0_burst = BURST_W'(4095);
    wait_cycles(3000);
    foreach (leads[index]) begin
      age_future_round(2 * index, leads[index], 0);
      age_future_round(2 * index + 1, leads[index], 1);
    end
  endtask

  // fairness rule with the tentative reset values, or off
  function automatic void set_fair_rule(bit on);
    cfg.fair_period = on ? FAIR_PERIOD_W'(48) : '0;
    cfg.fair_window = on ? FAIR_WINDOW_W'(32) : '0;
    cfg.fair_on = on;
  endfunction

  // Packets whose births lead the clock by 40 epochs, and packets without a lead, leave on
  // the escape and adaptive vcs of east and north and on the local port, with the fairness
  // rule off and then on. With the rule off every birth leaves as birth + AGE_HOP. With it on,
  // the scoreboard expects the bound of the rule on the escape vcs of east and north, and
  // every leading flit sent there must have been cut back.
  task automatic run_escape_clamp();
    int east;
    int north;
    int lead;
    lead = 40;
    east = HERE_Y * MESH_X + (MESH_X - 1);
    north = (MESH_Y - 1) * MESH_X + HERE_X;
    wait_cycles(100);
    for (int round = 0; round < 2; round++) begin
      int expect_clamped;
      set_fair_rule(round == 1);
      scoreboard.clamp_on = round == 1;
      scoreboard.clamped = 0;
      expect_clamped = 0;
      for (int count = 0; count < 12; count++) begin
        tb_packet packets[$];
        int start;
        start = cycle + 2;

        // west to east with the source two hops from the next router, south to north likewise
        packets.push_back(fixed_packet(PORT_WEST, east, 1, MODE_ORDERED, 4, 1));
        packets[$].src_node = NODE_ID - 1;
        packets.push_back(fixed_packet(PORT_SOUTH, north, 2, MODE_ORDERED, 3, 1));
        packets[$].src_node = NODE_ID - MESH_X;
        packets.push_back(fixed_packet(PORT_WEST, east, 0, MODE_OPEN, 4, 0));
        packets[$].src_node = NODE_ID - 1;
        packets.push_back(fixed_packet(PORT_NORTH, NODE_ID, 1, MODE_ORDERED, 2, 1));
        packets[$].src_node = NODE_ID + MESH_X;
        packets.push_back(fixed_packet(PORT_LOCAL, east, 3, MODE_ORDERED, 3, 1));
        packets[$].src_node = NODE_ID;
        foreach (packets[index]) begin
          bit leads;
          leads = (count + index) % 2 == 0;
          packets[index].release_cycle = start + (count % 3);
          packets[index].birth = now + TIME_W'(start - cycle);
          if (leads) packets[index].birth += TIME_W'(lead * 16);
          else packets[index].birth -= TIME_W'(($urandom_range(0, 1) ? 0 : 30) * 16);
          send(packets[index]);
          if (leads && packets[index].on_escape && packets[index].dest != NODE_ID) begin
            expect_clamped += int'(packets[index].len);
          end
        end
        wait_delivered();
        wait_cycles($urandom_range(0, 20));
      end
      wait_credits_back();
      $display("round %0d, rule %s: %0d flits cut back, %0d expected", round,
               round ? "on" : "off", scoreboard.clamped, round ? expect_clamped : 0);
      if (scoreboard.clamped != (round ? expect_clamped : 0)) begin
        fail($sformatf("round %0d: %0d flits cut back, not %0d", round, scoreboard.clamped,
                       round ? expect_clamped : 0));
      end
    end
    scoreboard.clamp_on = 0;
  endtask

  task automatic final_checks();
    scoreboard.final_check();
    for (int port = 0; port < PORTS; port++) begin
      if (senders[port].credit_errors != 0) fail("extra credits returned");
      for (int vc = 0; vc < VCS; vc++) begin
        if (senders[port].credits[vc] != DEPTH) begin
          fail($sformatf(
               "input port %0d vc %0d holds %0d of %0d credits",
               port,
               vc,
               senders[port].credits[vc],
               DEPTH
               ));
        end
      end
    end
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (stat_total[counter] != expect_total[counter]) begin
        fail($sformatf(
             "counter %0d counted %0d, expected %0d",
             counter,
             stat_total[counter],
             expect_total[counter]
             ));
      end
    end
    if (check_events) begin
      if (events.size() != expect_events.size()) begin
        fail($sformatf("%0d error events, expected %0d", events.size(), expect_events.size()));
      end else begin
        foreach (events[index]) begin
          if (events[index] != expect_events[index]) begin
            fail($sformatf(
                 "error event %0d is %p, expected %p", index, events[index], expect_events[index]));
            break;
          end
        end
      end
    end else if (expect_events.size() == 0 && events.size() != 0) begin
      fail("unexpected error events");
    end
  endtask

  initial begin
    inject_e kinds[$];
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    void'($urandom(seed));

    cycle = 0;
    now = '0;
    next_id = 1;
    running = 0;
    failures = 0;
    corrected_peak = 0;
    cover_local_head_queued = 0;
    cover_local_head_at_grant = 0;
    check_events = 0;
    stream_port = -1;
    stream_input = -1;
    stream_vc = -1;
    drive_valid = '0;
    drive_vc = '0;
    drive_flit = '0;
    drive_credit_valid = '0;
    drive_credit_vc = '0;
    scoreboard = new();
    for (int port = 0; port < PORTS; port++) begin
      senders[port]   = new(port);
      receivers[port] = new(port);
    end
    foreach (stat_total[counter]) begin
      stat_total[counter]   = 0;
      expect_total[counter] = 0;
    end

    cfg = '0;
    cfg.port_enable = '1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) cfg.class_weight[cls] = WEIGHT_RESET;
    cfg.c0_rate = C0_RATE_RESET;
    cfg.c0_burst = C0_BURST_RESET;
    cfg.stall_limit = STALL_LIMIT_RESET;
    cfg.gap_limit = GAP_LIMIT_RESET;

    rst_n = 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    running = 1;
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "random": run_random(150, 0, 20);
      "random_xy": begin
        cfg.xy_only = 1'b1;
        scoreboard.xy_only = 1'b1;
        run_random(150, 0, 20);
      end
      "ordered": run_random(120, 1, 12);
      "random_heavy": run_random(200, 0, 4, 1);
      "tier_c0_light": run_class0_light();
      "tier_c0": run_shares(64, 16, '{4, 4, 4, 4});
      "tier_wrr": run_shares(0, 16, '{1, 2, 4, 8});
      "tier_c0_cross": run_shares(64, 16, '{4, 4, 4, 4}, 1);
      "tier_wrr_local": run_shares(0, 16, '{1, 2, 4, 8}, 0, PORT_LOCAL);
      "switch_match": run_match();
      "tier_age": run_age();
      "adaptive_credit": run_adaptive_credit();
      "escape_stream": run_escape_stream();
      "escape_stream_deep": run_escape_stream_deep();
      "side_refill_offsets": run_side_offsets();
      "side_refill_overlap": begin
        run_side_heavy(300, 3);
        require_cover("two grants of one port with side RAM reads in one cycle", cover_overlap);
      end
      "side_ram_same_address": begin
        run_side_crowd(1500);
        foreach (cover_second[port]) begin
          $display("second iteration grants of port %0d: %0d", port, cover_second[port]);
        end
        foreach (cover_second_arrival[unsent]) begin
          $display("second iteration grant with an arrival, %0d unsent: %0d", unsent,
                   cover_second_arrival[unsent]);
        end
        require_cover("side RAM read of the address written", cover_same_address);
      end
      "tier_age_arrival": run_age_arrival();
      "tier_age_long_wait": run_age_long_wait();
      "tier_age_hot_spot": run_age_hot_spot();
      "tier_age_top_hold": run_age_top_hold();
      "tier_age_top_next": run_age_top_next();
      "ecc_side_ram": run_ecc_side_ram();
      "ecc_buffer": run_ecc_buffer();
      "ecc_burst": run_ecc_burst();
      "local_follow": run_local_follow();
      "ecc_single_b": begin
        kinds = '{INJECT_CTRL_B_SINGLE, INJECT_HDR_B_SINGLE};
        run_ecc(kinds, 0);
      end
      "latency": run_latency();
      "reset_edge": run_reset_edge(4);
      "ecc_two_kinds": run_two_kinds();
      "tier_age_top_body": run_age_top_body();
      "tier_age_top_escape": run_age_top_escape();
      "tier_age_escape_place": run_age_escape_place();
      "tier_age_escape_limit": run_age_escape_limit();
      "tier_age_escape_limit_high": run_age_escape_limit_high();
      "tier_age_top_edge": run_age_top_edge();
      "tier_age_escape_boundary": run_age_escape_boundary();
      "tier_age_escape_boundary_high": run_age_escape_boundary_high();
      "tier_age_future": run_age_future();
      "escape_clamp": run_escape_clamp();
      "ecc_single": begin
        kinds = '{INJECT_PAYLOAD_SINGLE, INJECT_CTRL_SINGLE, INJECT_HDR_SINGLE};
        run_ecc(kinds, 0);
      end
      "ecc_double_payload": begin
        kinds = '{INJECT_PAYLOAD_DOUBLE};
        run_ecc(kinds, 0);
      end
      "ecc_poisoned_payload": begin
        kinds = '{INJECT_POISONED_DOUBLE, INJECT_POISONED_SINGLE, INJECT_PAYLOAD_DOUBLE};
        run_ecc(kinds, 0);
      end
      "ecc_double_header": begin
        kinds = '{
            INJECT_HDR_A_DOUBLE,
            INJECT_HDR_B_DOUBLE,
            INJECT_CTRL_A_DOUBLE,
            INJECT_CTRL_B_DOUBLE
        };
        run_ecc(kinds, 0);
      end
      "ecc_mix": begin
        kinds = '{
            INJECT_PAYLOAD_SINGLE,
            INJECT_PAYLOAD_DOUBLE,
            INJECT_CTRL_SINGLE,
            INJECT_HDR_SINGLE,
            INJECT_HDR_A_DOUBLE,
            INJECT_HDR_B_DOUBLE,
            INJECT_CTRL_A_DOUBLE,
            INJECT_CTRL_B_DOUBLE
        };
        run_ecc(kinds, 1);
      end
      default: $fatal(1, "TEST FAILED: unknown test %s", test_name);
    endcase

    wait_credits_back();
    final_checks();
    failures += scoreboard.errors;
    $display("%0d packets, %0d flits out, %0d cycles", scoreboard.packets_total,
             scoreboard.flits_out, cycle);
    if (failures != 0) begin
      $display("TEST FAILED: %0d errors", failures);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
