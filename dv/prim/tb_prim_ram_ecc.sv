module tb_prim_ram_ecc #(
    parameter int unsigned WIDTH  = 24,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned COPIES = 2
) (
    input logic clk
);
  import phk_fault_pkg::*;

  localparam int unsigned CYCLES = 6000;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CODE_W = WIDTH + phk_pkg::secded_check_w(WIDTH);

  typedef enum int {
    CLEAN,
    SINGLE,
    DOUBLE
  } damage_e;

  typedef logic [COPIES-1:0] copies_t;

  int errors = 0;
  int checks = 0;
  string first_failure = "";
  int unsigned seen[4];

  logic rst_n;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic rd_check;
  logic [WIDTH-1:0] rd_data;
  logic rd_corrected;
  logic rd_double;
  logic rd_lost;

  logic [WIDTH-1:0] contents[int];
  string path;

  initial path = $sformatf("%m");
  damage_e damage[int][COPIES];

  // write-back state of the model
  bit model_pending;
  int model_addr;
  copies_t model_copies;
  int unsigned model_scrubs;

  initial begin
    rst_n = 1'b1;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    rd_check = 1'b0;
  end

  phk_ram_ecc #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .COPIES(COPIES)
  ) u_ram (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (wr_en),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .rd_en       (rd_en),
      .rd_addr     (rd_addr),
      .rd_check    (rd_check),
      .rd_data     (rd_data),
      .rd_corrected(rd_corrected),
      .rd_double   (rd_double),
      .rd_lost     (rd_lost)
  );

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (first_failure == "") first_failure = $sformatf("ram_ecc %0d copies: %s", COPIES, what);
      if (errors <= 10) $display("ERROR: ram_ecc %0d copies: %s", COPIES, what);
    end
  endfunction

  function automatic int arm(int copy, damage_e kind);
    int flip_a;
    int flip_b;
    int slot;
    flip_a = $urandom_range(CODE_W - 1);
    flip_b = -1;
    if (kind == DOUBLE) begin
      do flip_b = $urandom_range(CODE_W - 1); while (flip_b == flip_a);
    end
    slot = phk_fault_add($sformatf("%s.u_ram.gen_copy[%0d].u_ram", path, copy), 0, 0, 0, flip_a,
                         flip_b);
    expect_true(slot >= 0, "no free fault slot");
    return slot;
  endfunction

  task automatic reset_ram();
    phk_fault_clear();
    contents.delete();
    damage.delete();
    model_pending = 0;
    model_scrubs = 0;
    rst_n = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    rd_check = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Each cycle the bench first picks the write of the cycle, then checks the read data of the
  // previous cycle against the model, then decides whether that read is used.
  task automatic run();
    bit reading;
    bit known;
    int read_addr;
    logic [WIDTH-1:0] expected;
    damage_e expected_damage[COPIES];
    copies_t read_held;
    bit read_overwritten;
    int slot[COPIES];
    damage_e fault[COPIES];
    copies_t found;
    copies_t held;
    copies_t fresh;
    bit want_corrected;
    bit want_double;
    bit want_lost;
    bit start;
    bit pending_now;
    int start_addr;

    reset_ram();
    reading = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // next write, with a fault in one copy now and then
      wr_en   = (cycle < DEPTH) || ($urandom_range(99) < 50);
      wr_addr = (cycle < DEPTH) ? ADDR_W'(cycle) : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = WIDTH'({$urandom, $urandom});
      for (int copy = 0; copy < COPIES; copy++) begin
        fault[copy] = CLEAN;
        if (wr_en && cycle >= DEPTH && $urandom_range(99) < 30) begin
          fault[copy] = damage_e'($urandom_range(2, 1));
          slot[copy]  = arm(copy, fault[copy]);
        end
      end

      // read data of the last cycle
      rd_check = 1'b0;
      start = 0;
      if (reading && known) begin
        found = '0;
        want_lost = 1;
        foreach (expected_damage[copy]) begin
          if (expected_damage[copy] != CLEAN) found[copy] = 1'b1;
          if (expected_damage[copy] != DOUBLE) want_lost = 0;
        end
        // a word whose write-back waits is read from the held value and is never lost
        pending_now = model_pending && model_addr == read_addr;
        held = read_held | (pending_now ? model_copies : '0);
        if (held != '0) want_lost = 0;
        want_corrected = 0;
        want_double = want_lost;
        foreach (expected_damage[copy]) begin
          if (expected_damage[copy] == SINGLE && !held[copy]) want_corrected = 1;
          if (expected_damage[copy] == DOUBLE && !held[copy]) want_double = 1;
        end
        expect_true(
            rd_corrected == want_corrected && rd_double == want_double && rd_lost == want_lost,
            $sformatf(
            "cycle %0d flags %b%b%b, expected %b%b%b",
            cycle,
            rd_corrected,
            rd_double,
            rd_lost,
            want_corrected,
            want_double,
            want_lost
            ));
        if (!want_lost) begin
          expect_true(rd_data == expected, $sformatf(
                      "cycle %0d rd_data %h expected %h", cycle, rd_data, expected));
        end
        seen[want_lost?3 : want_double?2 : want_corrected?1 : 0]++;

        rd_check = $urandom_range(99) < 75;
        fresh = found & ~held;
        start_addr = read_addr;
        start = rd_check && (fresh != '0) && !want_lost && !read_overwritten &&
            !(wr_en && int'(wr_addr) == read_addr) &&
            (!model_pending || !wr_en || int'(wr_addr) == model_addr || pending_now);
      end

      // next read
      rd_en   = $urandom_range(99) < 70;
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      reading = rd_en;
      read_addr = int'(rd_addr);
      known   = contents.exists(read_addr);
      read_held = (model_pending && model_addr == read_addr) ? model_copies : '0;
      read_overwritten = wr_en && (wr_addr == rd_addr);
      if (known) begin
        expected = contents[read_addr];
        foreach (expected_damage[copy]) expected_damage[copy] = damage[read_addr][copy];
      end

      @(posedge clk);
      #1;

      // model the edge: write-back, then the new pending word, then the write
      if (model_pending && !wr_en) begin
        for (int copy = 0; copy < COPIES; copy++) begin
          if (model_copies[copy]) damage[model_addr][copy] = CLEAN;
        end
        model_scrubs++;
      end
      if (start) begin
        model_copies = (pending_now && wr_en) ? (model_copies | fresh) : fresh;
        model_pending = 1;
        model_addr = start_addr;
      end else if (!wr_en || int'(wr_addr) == model_addr) begin
        model_pending = 0;
      end
      if (wr_en) begin
        contents[int'(wr_addr)] = wr_data;
        for (int copy = 0; copy < COPIES; copy++) begin
          damage[int'(wr_addr)][copy] = fault[copy];
          if (fault[copy] != CLEAN) begin
            expect_true(phk_fault_was_applied(slot[copy]) != 0, "fault not applied to its write");
          end
        end
      end
      wr_en = 1'b0;
    end
    rd_en = 1'b0;
    rd_check = 1'b0;
    expect_true(
        seen[0] > 100 && seen[1] > 100 && (COPIES == 1 || seen[2] > 100) && seen[3] > 20, $sformatf(
        "reads clean %0d, corrected %0d, double %0d, lost %0d", seen[0], seen[1], seen[2], seen[3]
        ));
    expect_true(model_scrubs > 100, $sformatf("only %0d write-backs", model_scrubs));

    // the stored words must match the model once the last write-back is done
    @(posedge clk);
    #1;
    if (model_pending) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        if (model_copies[copy]) damage[model_addr][copy] = CLEAN;
      end
    end
    for (int addr = 0; addr < DEPTH; addr++) begin
      bit got_single;
      bit got_bad;
      bit want_single;
      bit want_bad;
      read_word(addr, 1'b0, got_single, got_bad);
      want_single = 0;
      want_bad = 0;
      for (int copy = 0; copy < COPIES; copy++) begin
        if (damage[addr][copy] == SINGLE) want_single = 1;
        if (damage[addr][copy] == DOUBLE) want_bad = 1;
      end
      expect_true(got_single == want_single && got_bad == want_bad, $sformatf(
                  "sweep word %0d flags %b%b, expected %b%b", addr, got_single, got_bad,
                  want_single, want_bad));
    end
  endtask

  // one read, leaving the data cycle open so the caller sees the flags
  task automatic read_word(int addr, bit check, output bit corrected, output bit double_error);
    rd_en = 1'b1;
    rd_addr = ADDR_W'(addr);
    @(posedge clk);
    #1;
    rd_en = 1'b0;
    rd_check = check;
    corrected = rd_corrected;
    double_error = rd_double;
  endtask

  task automatic idle(int cycles);
    rd_en = 1'b0;
    wr_en = 1'b0;
    rd_check = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic write_word(int addr, logic [WIDTH-1:0] data, damage_e kind[COPIES]);
    int slot[COPIES];
    rd_check = 1'b0;
    for (int copy = 0; copy < COPIES; copy++) begin
      if (kind[copy] != CLEAN) slot[copy] = arm(copy, kind[copy]);
    end
    wr_en   = 1'b1;
    wr_addr = ADDR_W'(addr);
    wr_data = data;
    @(posedge clk);
    #1;
    wr_en = 1'b0;
    for (int copy = 0; copy < COPIES; copy++) begin
      if (kind[copy] != CLEAN) begin
        expect_true(phk_fault_was_applied(slot[copy]) != 0, "fault not applied to its write");
      end
    end
    contents[addr] = data;
  endtask

  function automatic logic [CODE_W-1:0] stored(int addr);
    return u_ram.gen_copy[0].u_ram.memory[addr];
  endfunction

  // Reads a word in every cycle with the reads used and counts the reports.
  task automatic read_burst(int addr, int reads, output int corrected, output int double_error);
    corrected = 0;
    double_error = 0;
    rd_check = 1'b0;
    for (int index = 0; index <= reads; index++) begin
      rd_en = (index < reads);
      rd_addr = ADDR_W'(addr);
      @(posedge clk);
      #1;
      if (index < reads) begin
        rd_check = 1'b1;
        if (rd_corrected) corrected++;
        if (rd_double) double_error++;
        if (!rd_lost) begin
          expect_true(rd_data == contents[addr], $sformatf(
                      "word %0d read %h, expected %h", addr, rd_data, contents[addr]));
        end
      end
    end
    rd_en = 1'b0;
    rd_check = 1'b0;
  endtask

  function automatic void damage_of(damage_e kind0, damage_e kind1, output damage_e kind[COPIES]);
    kind[0] = kind0;
    if (COPIES > 1) kind[1] = kind1;
  endfunction

  // one fault then many used reads reports it exactly once, and a lost word on every read
  task automatic run_count_once();
    damage_e kind[COPIES];
    damage_e cases[5][2];
    int corrected;
    int double_error;
    int want_corrected;
    int want_double;
    bit lost;

    cases = '{
        '{SINGLE, CLEAN},
        '{DOUBLE, CLEAN},
        '{CLEAN, SINGLE},
        '{SINGLE, DOUBLE},
        '{DOUBLE, DOUBLE}
    };
    reset_ram();
    for (int addr = 0; addr < DEPTH; addr++) begin
      damage_of(CLEAN, CLEAN, kind);
      write_word(addr, WIDTH'({$urandom, $urandom}), kind);
    end
    foreach (cases[index]) begin
      if (COPIES == 1 && cases[index][0] == CLEAN) continue;
      damage_of(cases[index][0], cases[index][1], kind);
      lost = (kind[0] == DOUBLE) && (COPIES == 1 || kind[COPIES-1] == DOUBLE);
      write_word(index, WIDTH'({$urandom, $urandom}), kind);
      read_burst(index, 12, corrected, double_error);
      want_corrected = 0;
      want_double = 0;
      foreach (kind[copy]) begin
        if (kind[copy] == SINGLE) want_corrected = 1;
        if (kind[copy] == DOUBLE) want_double = 1;
      end
      if (lost) want_double = 12;
      if (lost) want_corrected = 0;
      expect_true(corrected == want_corrected && double_error == want_double, $sformatf(
                  "count_once case %0d: %0d corrected and %0d double in 12 reads, expected %0d and %0d",
                  index, corrected, double_error, want_corrected, want_double));

      // the stored word is repaired unless it was lost
      idle(2);
      read_burst(index, 1, corrected, double_error);
      expect_true(lost ? (double_error == 1) : (corrected == 0 && double_error == 0), $sformatf(
                  "count_once case %0d: word not repaired (%0d, %0d)", index, corrected,
                  double_error));
    end
  endtask

  // A write to the same word in the read cycle, the data cycle or the cycle after wins over the
  // write-back, and the newer value must survive.
  task automatic run_same_word();
    damage_e kind[COPIES];
    damage_e clean[COPIES];
    int total_corrected;
    int total_double;
    logic [WIDTH-1:0] newer;

    reset_ram();
    damage_of(CLEAN, CLEAN, clean);
    for (int addr = 0; addr < DEPTH; addr++) begin
      write_word(addr, WIDTH'({$urandom, $urandom}), clean);
    end
    for (int offset = 0; offset < 3; offset++) begin
      damage_of(SINGLE, CLEAN, kind);
      write_word(3, WIDTH'({$urandom, $urandom}), kind);
      newer = WIDTH'({$urandom, $urandom});

      // offset 0 writes in the read cycle, 1 in the data cycle, 2 in the cycle after
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(3);
      wr_en   = (offset == 0);
      wr_addr = ADDR_W'(3);
      wr_data = newer;
      @(posedge clk);
      #1;
      rd_en = 1'b0;
      rd_check = 1'b1;
      expect_true(rd_corrected, $sformatf("same_word offset %0d: error not seen", offset));
      wr_en = (offset == 1);
      @(posedge clk);
      #1;
      rd_check = 1'b0;
      wr_en = (offset == 2);
      @(posedge clk);
      #1;
      wr_en = 1'b0;
      contents[3] = newer;
      idle(3);
      expect_true(u_ram.scrub_pending == 1'b0, $sformatf(
                  "same_word offset %0d: write-back still pending", offset));
      read_burst(3, 3, total_corrected, total_double);
      expect_true(total_corrected == 0 && total_double == 0, $sformatf(
                  "same_word offset %0d: newer word reads %0d corrected, %0d double", offset,
                  total_corrected, total_double));
    end
  endtask

  // Writes to other words hold the write-back back, and it goes in the first free cycle.
  task automatic run_other_word();
    damage_e kind[COPIES];
    damage_e clean[COPIES];
    logic [CODE_W-1:0] damaged;
    int corrected;
    int double_error;
    bit seen_corrected;
    bit seen_double;

    reset_ram();
    damage_of(CLEAN, CLEAN, clean);
    for (int addr = 0; addr < DEPTH; addr++) begin
      write_word(addr, WIDTH'({$urandom, $urandom}), clean);
    end
    damage_of(SINGLE, CLEAN, kind);
    write_word(5, WIDTH'({$urandom, $urandom}), kind);
    damaged = stored(5);

    read_word(5, 1'b1, seen_corrected, seen_double);
    expect_true(seen_corrected, "other_word: error not seen");
    for (int cycle = 0; cycle < 8; cycle++) begin
      wr_en = 1'b1;
      wr_addr = ADDR_W'(6 + (cycle % 2));
      wr_data = WIDTH'({$urandom, $urandom});
      contents[int'(wr_addr)] = wr_data;
      rd_en = 1'b1;
      rd_addr = ADDR_W'(5);
      rd_check = 1'b1;
      if (cycle != 0) begin
        expect_true(!rd_corrected && !rd_double, $sformatf(
                    "other_word: pending word reported again in write %0d", cycle));
      end
      @(posedge clk);
      #1;
      rd_check = 1'b0;
      expect_true(stored(5) == damaged, $sformatf(
                  "other_word: write-back went in beside write %0d", cycle));
    end
    wr_en = 1'b0;
    rd_en = 1'b0;
    rd_check = 1'b1;
    expect_true(!rd_corrected && !rd_double, "other_word: pending word reported again");
    @(posedge clk);
    #1;
    rd_check = 1'b0;
    expect_true(stored(5) != damaged, "other_word: write-back not done in the first free cycle");
    read_burst(5, 3, corrected, double_error);
    expect_true(corrected == 0 && double_error == 0, "other_word: repaired word still reports");
    for (int addr = 6; addr < 8; addr++) begin
      read_burst(addr, 1, corrected, double_error);
    end
  endtask

  // An error found while another word waits for its write-back is reported and left, so every
  // used read reports it until one finds the slot free.
  task automatic run_second_fault();
    damage_e kind[COPIES];
    damage_e clean[COPIES];
    int corrected;
    int double_error;
    int second_reports;

    reset_ram();
    damage_of(CLEAN, CLEAN, clean);
    for (int addr = 0; addr < DEPTH; addr++) begin
      write_word(addr, WIDTH'({$urandom, $urandom}), clean);
    end
    damage_of(SINGLE, CLEAN, kind);
    write_word(1, WIDTH'({$urandom, $urandom}), kind);
    damage_of(COPIES > 1 ? CLEAN : SINGLE, DOUBLE, kind);
    write_word(2, WIDTH'({$urandom, $urandom}), kind);

    // word 1 takes the slot, and writes to word 9 keep it pending while word 2 is read
    second_reports = 0;
    for (int cycle = 0; cycle < 8; cycle++) begin
      rd_en = (cycle < 7);
      rd_addr = ADDR_W'((cycle == 0) ? 1 : 2);
      wr_en = (cycle >= 1);
      wr_addr = ADDR_W'(9);
      wr_data = WIDTH'({$urandom, $urandom});
      if (wr_en) contents[9] = wr_data;
      rd_check = (cycle >= 1);
      if (cycle == 1) expect_true(rd_corrected, "second_fault: first word not reported");
      if (cycle >= 2 && (rd_corrected || rd_double)) second_reports++;
      @(posedge clk);
      #1;
    end
    wr_en = 1'b0;
    rd_check = 1'b0;
    expect_true(second_reports == 6, $sformatf(
                "second_fault: second word reported %0d times in 6 reads while the slot was busy",
                second_reports));
    @(posedge clk);
    #1;

    // the slot is free again, so the next used read takes the second word
    read_burst(2, 6, corrected, double_error);
    expect_true(corrected + double_error == 1, $sformatf(
                "second_fault: second word reported %0d times once the slot was free",
                corrected + double_error));
    idle(2);
    read_burst(1, 2, corrected, double_error);
    expect_true(corrected == 0 && double_error == 0, "second_fault: first word not repaired");
    read_burst(2, 2, corrected, double_error);
    expect_true(corrected == 0 && double_error == 0, "second_fault: second word not repaired");
  endtask

  // copies of a word damaged in place at the next edge, without a write
  logic [COPIES-1:0] poke_copies = '0;
  int poke_addr;
  logic [CODE_W-1:0] poke_mask;

  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_poke
    always @(posedge clk) begin
      if (poke_copies[copy]) u_ram.gen_copy[copy].u_ram.memory[poke_addr] ^= poke_mask;
    end
  end

  // The other copy of a word whose write-back waits is damaged too. Its reads take the held
  // value and never report the word lost, also in the cycle in which its write-back is done
  // and another word's starts at once.
  task automatic run_pending_lost();
    damage_e kind[COPIES];
    damage_e clean[COPIES];
    int corrected;
    int double_error;
    int first;
    int second;

    if (COPIES < 2) return;
    reset_ram();
    damage_of(CLEAN, CLEAN, clean);
    for (int addr = 0; addr < DEPTH; addr++) begin
      write_word(addr, WIDTH'({$urandom, $urandom}), clean);
    end
    damage_of(DOUBLE, CLEAN, kind);
    write_word(4, WIDTH'({$urandom, $urandom}), kind);
    damage_of(SINGLE, CLEAN, kind);
    write_word(7, WIDTH'({$urandom, $urandom}), kind);

    // copy 0 of word 4 is found, and writes to word 9 hold its write-back
    rd_en = 1'b1;
    rd_addr = ADDR_W'(4);
    @(posedge clk);
    #1;
    rd_en = 1'b0;
    rd_check = 1'b1;
    expect_true(rd_double && !rd_lost, "pending_lost: copy 0 not found");
    wr_en = 1'b1;
    wr_addr = ADDR_W'(9);
    wr_data = WIDTH'({$urandom, $urandom});
    contents[9] = wr_data;
    first = $urandom_range(CODE_W - 1);
    do second = $urandom_range(CODE_W - 1); while (second == first);
    poke_addr = 4;
    poke_mask = (CODE_W'(1) << first) | (CODE_W'(1) << second);
    poke_copies = copies_t'(2);
    @(posedge clk);
    #1;
    poke_copies = '0;
    rd_check = 1'b0;
    expect_true(u_ram.scrub_pending && u_ram.scrub_addr == ADDR_W'(4),
                "pending_lost: no write-back pending for word 4");

    // both copies are now damaged, and the read takes the held value
    rd_en = 1'b1;
    rd_addr = ADDR_W'(4);
    @(posedge clk);
    #1;
    rd_en = 1'b0;
    rd_check = 1'b1;
    expect_true(!rd_lost && rd_double && !rd_corrected && rd_data == contents[4], $sformatf(
                "pending_lost: read beside the write-back gives flags %b%b%b data %h, expected 010 %h",
                rd_corrected, rd_double, rd_lost, rd_data, contents[4]));
    @(posedge clk);
    #1;
    rd_check = 1'b0;
    expect_true(u_ram.scrub_pending && u_ram.scrub_copies == copies_t'(3),
                "pending_lost: copy 1 did not join the write-back");

    // word 7 is read beside a write, then found in a free cycle in which word 4 is written
    // back and read again, so word 7 takes the write-back register at once
    rd_en = 1'b1;
    rd_addr = ADDR_W'(7);
    @(posedge clk);
    #1;
    wr_en = 1'b0;
    rd_check = 1'b1;
    expect_true(rd_corrected, "pending_lost: word 7 not found");
    rd_addr = ADDR_W'(4);
    @(posedge clk);
    #1;
    rd_en = 1'b0;
    rd_check = 1'b1;
    expect_true(u_ram.scrub_addr == ADDR_W'(7), "pending_lost: word 7 did not start its write-back");
    expect_true(!rd_lost && !rd_double && !rd_corrected && rd_data == contents[4], $sformatf(
                "pending_lost: read in the write-back cycle gives flags %b%b%b data %h, expected 000 %h",
                rd_corrected, rd_double, rd_lost, rd_data, contents[4]));
    @(posedge clk);
    #1;
    rd_check = 1'b0;
    idle(2);
    read_burst(4, 2, corrected, double_error);
    expect_true(corrected == 0 && double_error == 0, "pending_lost: word 4 not repaired");
    read_burst(7, 2, corrected, double_error);
    expect_true(corrected == 0 && double_error == 0, "pending_lost: word 7 not repaired");
  endtask

  task automatic run_scrub();
    run_count_once();
    run_same_word();
    run_other_word();
    run_second_fault();
    run_pending_lost();
  endtask

endmodule
