  // Directed test of the escape stall of rule 1. A blocking flow puts a packet on the class 1
  // escape vc and its credit is held back. A probe flow that sent a head earlier in the same
  // period, and has nothing outstanding, is decided a chosen number of cycles after the
  // blocking head was on the link.
  localparam int unsigned STALL_BLOCK_DEST = 9;
  localparam int unsigned STALL_BLOCK_CLS = 1;

  int unsigned stall_seq[int];

  function automatic int unsigned stall_next(int unsigned dest, int unsigned cls);
    int flow;
    flow = int'(dest * NUM_CLASSES + cls);
    if (!stall_seq.exists(flow)) stall_seq[flow] = 0;
    return stall_seq[flow]++;
  endfunction

  task automatic stall_send(int unsigned dest, int unsigned cls, int unsigned len, mode_e mode,
                            int unsigned decide_now);
    int unsigned seq;
    seq = stall_next(dest, cls);
    if (int'(now) >= int'(decide_now) - 1) fail($sformatf("cycle %0d already passed", decide_now));
    while (now != TIME_W'(decide_now - 1)) @(negedge clk);
    fence_frame(dest, cls, len);
    idle_expect(dest, cls, seq, mode, decide_now);
  endtask

  task automatic stall_release_all();
    held_vc = -1;
    repeat (2) @(negedge clk);
    foreach (held_credits[i]) fence_credits.push_back(held_credits[i]);
    held_credits.delete();
    repeat (NUM_VCS + 4) @(negedge clk);
    if (fence_credits.size() != 0) fail("credits still due after the round");
  endtask

  // One round from base, a multiple of the idle period, with every flow of the round idle at
  // base. The blocking head is on the link at base + 45, and release_at, when set, returns one
  // of its two credits in that cycle after base.
  task automatic stall_round(int unsigned base, int unsigned probe_dest, int unsigned probe_cls,
                             int unsigned release_at, int unsigned probe_after, mode_e probe_mode);
    int unsigned link_at;
    int unsigned probe_at;

    stall_send(probe_dest, probe_cls, 1, MODE_OPEN, base + 4);
    fence_ack(probe_dest, probe_cls, MODE_OPEN, ACK_SEQUENCED);
    stall_send(STALL_BLOCK_DEST, STALL_BLOCK_CLS, 1, MODE_OPEN, base + 24);
    fence_ack(STALL_BLOCK_DEST, STALL_BLOCK_CLS, MODE_OPEN, ACK_SEQUENCED);

    held_vc = int'(escape_vc(CLASS_W'(STALL_BLOCK_CLS)));
    if (release_at != 0) held_release_at = base + release_at;
    stall_send(STALL_BLOCK_DEST, STALL_BLOCK_CLS, 2, MODE_ORDERED, base + 44);
    link_at = base + 45;
    probe_at = (release_at != 0) ? base + release_at + 1 + probe_after : link_at + probe_after;
    if (probe_at >= base + IDLE_PERIOD) fail("probe beyond the period of its first head");

    stall_send(probe_dest, probe_cls, 1, probe_mode, probe_at);
    $display("escape_stall: blocking head on the link at %0d%s, %0d/%0d decided at %0d, %s", link_at,
             (release_at != 0) ? $sformatf(", a credit back at %0d", base + release_at) : "",
             probe_dest, probe_cls, probe_at, probe_mode.name());
    fence_ack(probe_dest, probe_cls, probe_mode, ACK_SEQUENCED);
    fence_ack(STALL_BLOCK_DEST, STALL_BLOCK_CLS, MODE_ORDERED, ACK_SEQUENCED);
    held_release_at = -1;
    stall_release_all();
    expect_quiet("escape stall round");
  endtask

  initial begin
    if (test_name == "escape_stall") begin
      inject.valid = 1'b0;
      inject.flit = '0;
      ack.valid = 1'b0;
      ack.msg = '0;
      link.credit_valid = 1'b0;
      link.credit_vc = '0;
      wait (rst_n);
      repeat (3) @(negedge clk);

      // 63 cycles of the stall leave the probe ordered, and the 64th sends it open
      stall_round(1 * IDLE_PERIOD, 10, 1, 0, 63, MODE_ORDERED);
      stall_round(4 * IDLE_PERIOD, 11, 1, 0, 64, MODE_OPEN);

      // a credit back starts the count again
      stall_round(7 * IDLE_PERIOD, 12, 1, 60, 63, MODE_ORDERED);
      stall_round(10 * IDLE_PERIOD, 13, 1, 60, 64, MODE_OPEN);

      // the stall is per class
      stall_round(13 * IDLE_PERIOD, 14, 2, 0, 70, MODE_ORDERED);
      $display("TEST PASSED");
      $finish;
    end
  end
