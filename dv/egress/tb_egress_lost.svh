  // Both copies of one descriptor word get two flipped bits while its packet waits in the
  // ready queue, so the reader finds the word lost when it takes the packet.
  int unsigned walks_done = 0;
  int unsigned lost_retirements = 0;
  int unsigned last_init_desc[MAX_NODES*NUM_CLASSES];
  longint lost_retire_cycle = -1;

  // corrections of the loss record where the reader uses it
  int unsigned record_corrections = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.lookup.used) begin
      if (u_dut.desc_lost[1] && u_dut.u_desc.record_single) record_corrections++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_reader.walk_end) walks_done++;
    if (rst_n && u_dut.reader_lost) begin
      lost_retirements++;
      lost_retire_cycle = cycle;
    end
    if (rst_n && u_dut.init.valid)
      last_init_desc[tb_model::key(u_dut.init.src, u_dut.init.cls)] = u_dut.admit.desc;
  end

  localparam int unsigned STATIC_W = PAGE_W + NODE_W + CLASS_W;
  localparam int unsigned STATIC_CODE_W = STATIC_W + secded_check_w(STATIC_W);
  localparam int unsigned PROGRESS_W = 2 * PAGE_W + LEN_W + 3;
  localparam int unsigned PROGRESS_CODE_W = PROGRESS_W + secded_check_w(PROGRESS_W);

  function automatic logic [PROGRESS_CODE_W-1:0] two_bits_of(int unsigned width);
    int unsigned first;
    int unsigned second;
    first  = $urandom_range(width - 1);
    second = $urandom_range(width - 2);
    if (second >= first) second++;
    return (PROGRESS_CODE_W'(1) << first) | (PROGRESS_CODE_W'(1) << second);
  endfunction

  task automatic damage_descriptor(int unsigned table_number, int unsigned desc);
    if (table_number == 2) begin
      u_dut.u_desc.u_static.gen_copy[0].u_ram.memory[desc] ^= STATIC_CODE_W'(two_bits_of(STATIC_CODE_W));
      u_dut.u_desc.u_static.gen_copy[1].u_ram.memory[desc] ^= STATIC_CODE_W'(two_bits_of(STATIC_CODE_W));
    end else begin
      u_dut.u_desc.u_progress.gen_copy[0].u_ram.memory[desc] ^= two_bits_of(PROGRESS_CODE_W);
      u_dut.u_desc.u_progress.gen_copy[1].u_ram.memory[desc] ^= two_bits_of(PROGRESS_CODE_W);
    end
    desc_damage++;
    expect_uncorrected++;
  endtask

  localparam int unsigned CHAIN_CODE_W = 2 * PAGE_W + secded_check_w(2 * PAGE_W);

  // one flipped bit in the record word that backs a progress word
  task automatic damage_record(int unsigned table_number, int unsigned desc);
    u_dut.u_desc.u_chain.memory[desc] ^= CHAIN_CODE_W'(1) << $urandom_range(CHAIN_CODE_W - 1);
  endtask

  // After a drain every page and descriptor is free again and nothing waits.
  task automatic check_store_empty(string what);
    if (int'(u_dut.u_pages.count_q) != STORE_PAGES)
      model.fail($sformatf("%s: %0d of %0d pages free", what, u_dut.u_pages.count_q, STORE_PAGES));
    if (!(&u_dut.u_decide.free_q)) model.fail($sformatf("%s: descriptor not returned", what));
    if (u_dut.u_decide.waiting_q != '0) model.fail($sformatf("%s: packet still waiting", what));
  endtask

  // Flow 2/1 sends an open (+slot=0) or reserved (+slot=1) packet that waits in the ready queue
  // behind a packet of 3/1 at a stopped sink, and its table 2 or 3 word (+table=) is lost.
  // Flows 3/1, 4/2 and 1/0 and later packets of 2/1 run beside it. The rounds take lengths of
  // one page, a few pages and the longest the mode allows, and in the last round the tail is
  // held back on the link until after the packet has been retired. With +record=1 the record
  // word behind the lost word also gets one flipped bit, which the reader must correct.
  task automatic test_lost_descriptor();
    int unsigned table_number = 2;
    int unsigned slot = 0;
    int unsigned target_key;
    int unsigned lengths[4];
    bit landing;
    tb_packet p;
    tb_packet blocker;
    tb_packet target;
    tb_packet later[$];
    longint discards_before;
    int unsigned drops_before;
    int unsigned walks_before;
    int unsigned retirements_before;
    int unsigned doubles_before;
    int unsigned desc;
    int unsigned record = 0;
    int unsigned corrections_before;
    void'($value$plusargs("table=%d", table_number));
    void'($value$plusargs("slot=%d", slot));
    void'($value$plusargs("record=%d", record));
    if (!(table_number inside {2, 3})) model.fail($sformatf("no descriptor table %0d", table_number));
    target_key = tb_model::key(2, 1);
    lengths = '{3, (slot && 24 < 10) ? 24 - 1 : 10, slot ? 24 : 48,
                slot ? 24 : 20};

    void'(make(2, 1, 3));
    void'(make(3, 1, 5));
    wait_drained(60);
    check_store_empty("before the damage");

    foreach (lengths[round]) begin
      landing = (round == 3);
      sink_block = 1'b1;
      blocker = make(3, 1, 20);
      blocker.delay = 1;
      wait_drained(20);
      target = make(2, 1, lengths[round]);
      target.force_escape = slot;
      target.droppable = 1'b1;
      if (landing) begin
        // every flit but the tail lands before the damage, so no progress word rewrites it
        target.delay = 1;
        target.tail_earliest = cycle + 400;
        wait_cycles(80);
      end else begin
        wait_drained(40);
      end
      if (target.head_cycle < 0)
        model.fail($sformatf("round %0d: %s not appended behind the stopped sink", round,
                             target.name()));
      desc = last_init_desc[target_key];

      discards_before = counters[CNT_TX_DISCARDS];
      drops_before = drop_reports;
      walks_before = walks_done;
      retirements_before = lost_retirements;
      doubles_before = double_reports[7];
      corrections_before = record_corrections;
      damage_descriptor(table_number, desc);
      if (record) damage_record(table_number, desc);

      // other flows, and later packets of the same flow, beside the lost word
      sink_block = 1'b0;
      later.delete();
      for (int n = 0; n < 8; n++) begin
        p = make(2, 1, random_len(12));
        later.push_back(p);
        void'(make(3, 1, random_len(20)));
        void'(make(4, 2, random_len(20)));
        void'(make(1, 0, random_len(8)));
      end
      wait_drained(100);

      if (landing && !(target.tail_cycle > lost_retire_cycle && lost_retire_cycle >= 0))
        model.fail($sformatf("round %0d: tail landed at %0d, before the retirement at %0d", round,
                             target.tail_cycle, lost_retire_cycle));
      if (target.first_beat_cycle >= 0)
        model.fail($sformatf("round %0d: %s reached the port", round, target.name()));
      if (target.acks != 1)
        model.fail($sformatf("round %0d: %s acknowledged %0d times", round, target.name(), target.acks));
      if (blocker.outcome != OUT_DELIVERED)
        model.fail($sformatf("round %0d: %s ended as %s", round, blocker.name(),
                             blocker.outcome.name()));
      foreach (later[i]) begin
        if (later[i].outcome != OUT_DELIVERED)
          model.fail($sformatf("round %0d: %s ended as %s", round, later[i].name(),
                               later[i].outcome.name()));
      end
      if (counters[CNT_TX_DISCARDS] - discards_before != 1)
        model.fail($sformatf("round %0d: TX_DISCARDS rose by %0d", round,
                             counters[CNT_TX_DISCARDS] - discards_before));
      if (lost_retirements - retirements_before != 1)
        model.fail($sformatf("round %0d: %0d packets retired for a lost word", round,
                             lost_retirements - retirements_before));
      if (drop_reports != drops_before)
        model.fail($sformatf("round %0d: EGRESS_DROP raised for a lost descriptor word", round));
      if (double_reports[7] - doubles_before != 1 || last_table_report != 3'(table_number))
        model.fail($sformatf("round %0d: %0d table reports, the last for table %0d", round,
                             double_reports[7] - doubles_before, last_table_report));
      if (walks_done - walks_before != int'(table_number == 3))
        model.fail($sformatf("round %0d: %0d chain walks", round, walks_done - walks_before));
      if (record_corrections - corrections_before != (record && table_number == 3))
        model.fail($sformatf("round %0d: %0d record corrections where the record was used", round,
                             record_corrections - corrections_before));
      check_store_empty($sformatf("round %0d", round));
      $display("lost_descriptor round %0d: table %0d of %s in descriptor %0d, retired, %0d later packets delivered",
               round, table_number, target.name(), desc, later.size());
    end
  endtask
