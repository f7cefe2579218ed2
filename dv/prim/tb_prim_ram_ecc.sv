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

  int errors = 0;
  int checks = 0;
  string first_failure = "";
  int unsigned seen[4];

  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic rd_corrected;
  logic rd_double;
  logic rd_lost;

  logic [WIDTH-1:0] contents[int];
  string path;

  initial path = $sformatf("%m");
  damage_e damage[int][COPIES];

  initial begin
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    rd_en   = 1'b0;
    rd_addr = '0;
  end

  phk_ram_ecc #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .COPIES(COPIES)
  ) u_ram (
      .clk         (clk),
      .wr_en       (wr_en),
      .wr_addr     (wr_addr),
      .wr_data     (wr_data),
      .rd_en       (rd_en),
      .rd_addr     (rd_addr),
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

  // A write may carry a fault in any of its copies, so words with two damaged copies and lost
  // words are read too.
  task automatic run();
    bit reading;
    bit known;
    logic [WIDTH-1:0] expected;
    damage_e expected_damage[COPIES];
    int slot[COPIES];
    damage_e fault[COPIES];
    int flip_a;
    int flip_b;
    bit want_corrected;
    bit want_double;
    bit want_lost;

    reading = 0;
    @(posedge clk);
    #1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (reading && known) begin
        want_corrected = 0;
        want_double = 0;
        want_lost = 1;
        foreach (expected_damage[copy]) begin
          if (expected_damage[copy] == SINGLE) want_corrected = 1;
          if (expected_damage[copy] == DOUBLE) want_double = 1;
          if (expected_damage[copy] != DOUBLE) want_lost = 0;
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
      end

      // next write, with a fault in one copy now and then
      wr_en   = (cycle < DEPTH) || ($urandom_range(99) < 50);
      wr_addr = (cycle < DEPTH) ? ADDR_W'(cycle) : ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = WIDTH'({$urandom, $urandom});
      for (int copy = 0; copy < COPIES; copy++) begin
        fault[copy] = CLEAN;
        if (wr_en && cycle >= DEPTH && $urandom_range(99) < 30) begin
          fault[copy] = damage_e'($urandom_range(2, 1));
          flip_a = $urandom_range(CODE_W - 1);
          flip_b = -1;
          if (fault[copy] == DOUBLE) begin
            do flip_b = $urandom_range(CODE_W - 1); while (flip_b == flip_a);
          end
          slot[copy] = phk_fault_add($sformatf("%s.u_ram.gen_copy[%0d].u_ram", path, copy), 0, 0, 0,
                                     flip_a, flip_b);
          expect_true(slot[copy] >= 0, "no free fault slot");
        end
      end

      rd_en   = $urandom_range(99) < 70;
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
      reading = rd_en;
      known   = contents.exists(int'(rd_addr));
      if (known) begin
        expected = contents[int'(rd_addr)];
        foreach (expected_damage[copy]) expected_damage[copy] = damage[int'(rd_addr)][copy];
      end

      @(posedge clk);
      #1;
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
    expect_true(
        seen[0] > 100 && seen[1] > 100 && (COPIES == 1 || seen[2] > 100) && seen[3] > 20, $sformatf(
        "reads clean %0d, corrected %0d, double %0d, lost %0d", seen[0], seen[1], seen[2], seen[3]
        ));
    rd_en = 1'b0;
  endtask

endmodule
