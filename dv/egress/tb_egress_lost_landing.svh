  // The tail flit of the packet whose descriptor word is lost is held on the link, so the
  // reader takes the packet while it is still landing. The tail is released at offsets from
  // 0 to 11 cycles after the sink is released (+entry=0), the port stalls (+entry=1) or the
  // port is disabled (+entry=2), so it lands before, during or after the take. The packet is
  // open, or reserved in its slot with +slot=1.
  //
  // A progress word reaches the table a cycle after the writer sends it. When the writer sends
  // one for the packet in the take cycle or earlier, the table write falls no later than the
  // cycle after the read, so the read finds nothing and the packet is delivered. A later one
  // leaves the word lost at the take and the packet is retired.
  //
  // With +error_flag=1 the lost progress word reads back with the error flag set, so a
  // packet taken with the live word of the take cycle must still leave with a clear flag.
  int lost_watch_desc = -1;
  longint lost_take_cycle = -1;
  longint lost_progress_cycle = -1;

  // The error flag is bit 1 of the progress word, above the error tail. The second bit is
  // taken from the rest of the code word, so each copy holds a double error.
  localparam int unsigned PROGRESS_ERROR_BIT = 1;

  function automatic logic [PROGRESS_CODE_W-1:0] error_flag_and_one_more();
    int unsigned other;
    other = $urandom_range(PROGRESS_CODE_W - 2);
    if (other >= PROGRESS_ERROR_BIT) other++;
    return (PROGRESS_CODE_W'(1) << PROGRESS_ERROR_BIT) | (PROGRESS_CODE_W'(1) << other);
  endfunction

  task automatic damage_progress_error_flag(int unsigned desc);
    u_dut.u_desc.u_progress.gen_copy[0].u_ram.memory[desc] ^= error_flag_and_one_more();
    u_dut.u_desc.u_progress.gen_copy[1].u_ram.memory[desc] ^= error_flag_and_one_more();
    desc_damage++;
    expect_uncorrected++;
  endtask

  // The take and the progress word are sampled together at the falling edge, when the
  // signals of the cycle have settled, so their order does not depend on the order in which
  // the testbench processes run at the rising edge.
  always @(negedge clk) begin
    if (rst_n && lost_watch_desc >= 0) begin
      if (u_dut.lookup.used && int'(u_dut.lookup.desc) == lost_watch_desc &&
          lost_take_cycle < 0)
        lost_take_cycle = cycle;
      if (u_dut.progress.valid && int'(u_dut.progress.desc) == lost_watch_desc &&
          lost_progress_cycle < 0)
        lost_progress_cycle = cycle;
    end
  end

  task automatic test_lost_landing();
    int unsigned table_number = 3;
    int unsigned entry = 0;
    int unsigned slot = 0;
    int unsigned error_flag = 0;
    int unsigned replaced = 0;
    int unsigned target_key;
    int unsigned desc;
    tb_packet blocker;
    tb_packet target;
    longint discards_before;
    longint marked_before;
    longint release_cycle;
    int unsigned walks_before;
    int unsigned retirements_before;
    int unsigned doubles_before;
    int unsigned flow_drops_before;
    int unsigned faults = 0;
    bit rewritten;
    logic [STALL_W-1:0] limit_before;
    void'($value$plusargs("table=%d", table_number));
    void'($value$plusargs("entry=%d", entry));
    void'($value$plusargs("slot=%d", slot));
    void'($value$plusargs("error_flag=%d", error_flag));
    if (!(table_number inside {2, 3})) model.fail($sformatf("no descriptor table %0d", table_number));
    if (error_flag && table_number != 3) model.fail("the error flag is held in table 3 only");
    target_key = tb_model::key(2, 1);

    void'(make(2, 1, 3));
    void'(make(3, 1, 5));
    wait_drained(60);
    check_store_empty("before the damage");

    for (int round = 0; round < 24; round++) begin
      int unsigned len;
      int unsigned offset;
      string what;
      len = (round % 2 == 0) ? 5 : ((slot && 24 < 13) ? 24 : 13);
      offset = round / 2;

      // blocker at a stopped sink, then the target with its tail held
      sink_block = 1'b1;
      blocker = make(3, 1, 8);
      blocker.delay = 1;
      blocker.droppable = (entry != 0);
      wait_drained(20);
      target = make(2, 1, len);
      target.force_escape = slot;
      target.droppable = 1'b1;
      target.tail_earliest = longint'(1) << 62;
      wait_cycles(60);
      if (target.head_cycle < 0)
        model.fail($sformatf("round %0d: %s not appended behind the stopped sink", round,
                             target.name()));
      desc = last_init_desc[target_key];

      discards_before = counters[CNT_TX_DISCARDS];
      marked_before = counters[CNT_TX_ERROR_PACKETS];
      walks_before = walks_done;
      retirements_before = lost_retirements;
      doubles_before = double_reports[7];
      flow_drops_before = flow_drop_reports[target_key];
      lost_take_cycle = -1;
      lost_progress_cycle = -1;
      lost_watch_desc = int'(desc);
      if (error_flag) damage_progress_error_flag(desc);
      else damage_descriptor(table_number, desc);

      // release the port and the tail
      release_cycle = cycle;
      limit_before = cfg.stall_limit;
      case (entry)
        0: sink_block = 1'b0;
        1: cfg.stall_limit = STALL_W'(1);
        default: cfg.port_enable[NODE_ID] = 1'b0;
      endcase
      target.tail_earliest = release_cycle + offset;
      wait_cycles(40);
      cfg.stall_limit = limit_before;
      sink_block = 1'b0;
      cfg.port_enable[NODE_ID] = 1'b1;
      wait_drained(100);

      lost_watch_desc = -1;
      what = $sformatf("round %0d, %0d flits, tail %0d cycles after release", round, len, offset);
      if (lost_take_cycle < 0) model.fail($sformatf("%s: %s never taken", what, target.name()));
      rewritten = (table_number == 3) && (lost_progress_cycle >= 0) &&
          (lost_progress_cycle <= lost_take_cycle);
      $display("%s: taken at %0d, progress of the tail at %0d, %s", what,
               lost_take_cycle - release_cycle,
               (lost_progress_cycle < 0) ? -1 : lost_progress_cycle - release_cycle,
               rewritten ? "word written again by the read" : "word lost at the read");
      if (rewritten) begin
        expect_uncorrected--;
        if (target.outcome != OUT_DELIVERED || lost_retirements != retirements_before ||
            double_reports[7] != doubles_before) begin
          $display("%s: %s ended as %s with %0d lost retirements and %0d table reports", what,
                   target.name(), target.outcome.name(), lost_retirements - retirements_before,
                   double_reports[7] - doubles_before);
          faults++;
        end
        if (counters[CNT_TX_ERROR_PACKETS] != marked_before) begin
          $display("%s: TX_ERROR_PACKETS rose by %0d", what,
                   counters[CNT_TX_ERROR_PACKETS] - marked_before);
          faults++;
        end
        if (lost_progress_cycle == lost_take_cycle) replaced++;
      end else begin
        if (target.first_beat_cycle >= 0) begin
          $display("%s: %s reached the port", what, target.name());
          faults++;
        end
        if (target.acks != 1) begin
          $display("%s: %s acknowledged %0d times", what, target.name(), target.acks);
          faults++;
        end
        if (counters[CNT_TX_DISCARDS] - discards_before != ((entry == 0) ? 1 : 2)) begin
          $display("%s: TX_DISCARDS rose by %0d", what,
                   counters[CNT_TX_DISCARDS] - discards_before);
          faults++;
        end
        if (lost_retirements - retirements_before != 1) begin
          $display("%s: %0d packets retired for a lost word", what,
                   lost_retirements - retirements_before);
          faults++;
        end
        if (walks_done - walks_before != int'(table_number == 3)) begin
          $display("%s: %0d chain walks", what, walks_done - walks_before);
          faults++;
        end
        if (double_reports[7] - doubles_before != 1 || last_table_report != 3'(table_number)) begin
          $display("%s: %0d table reports, the last for table %0d", what,
                   double_reports[7] - doubles_before, last_table_report);
          faults++;
        end
        if (flow_drop_reports[target_key] != flow_drops_before) begin
          $display("%s: drop report for the flow of the lost word", what);
          faults++;
        end
      end
      check_store_empty(what);
    end
    if (error_flag && replaced == 0) model.fail("no progress word arrived in the take cycle");
    if (faults != 0) model.fail($sformatf("%0d faults in 24 rounds", faults));
  endtask
