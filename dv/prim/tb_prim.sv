module tb_prim;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk;
  int unsigned cycles;
  string test_name;
  int unsigned seed;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // benches
  tb_prim_secded #(.DATA_BITS(phk_pkg::CTRL_W)) u_secded_ctrl ();
  tb_prim_secded #(.DATA_BITS(phk_pkg::HEADER_W)) u_secded_header ();
  tb_prim_secded #(.DATA_BITS(phk_pkg::PAYLOAD_W)) u_secded_payload ();
  tb_prim_secded #(.DATA_BITS(1)) u_secded_one ();
  tb_prim_secded #(.DATA_BITS(57)) u_secded_full ();

  tb_prim_rr #(.N(1)) u_rr_1 (.clk(clk));
  tb_prim_rr #(.N(3)) u_rr_3 (.clk(clk));
  tb_prim_rr #(.N(8)) u_rr_8 (.clk(clk));
  tb_prim_rr #(.N(40)) u_rr_40 (.clk(clk));

  tb_prim_age #(
      .N(1),
      .LEVEL_W(8)
  ) u_age_1 (
      .clk(clk)
  );
  tb_prim_age #(
      .N(3),
      .LEVEL_W(2)
  ) u_age_3 (
      .clk(clk)
  );
  tb_prim_age #(
      .N(5),
      .LEVEL_W(8)
  ) u_age_5 (
      .clk(clk)
  );
  tb_prim_age #(
      .N(40),
      .LEVEL_W(8)
  ) u_age_40 (
      .clk(clk)
  );

  tb_prim_fifo #(
      .WIDTH(16),
      .DEPTH(1)
  ) u_fifo_1 (
      .clk(clk)
  );
  tb_prim_fifo #(
      .WIDTH(16),
      .DEPTH(2)
  ) u_fifo_2 (
      .clk(clk)
  );
  tb_prim_fifo #(
      .WIDTH(16),
      .DEPTH(5)
  ) u_fifo_5 (
      .clk(clk)
  );
  tb_prim_fifo #(
      .WIDTH(16),
      .DEPTH(16)
  ) u_fifo_16 (
      .clk(clk)
  );

  tb_prim_skid #(.WIDTH(16)) u_skid (.clk(clk));

  tb_prim_ram #(
      .WIDTH(32),
      .DEPTH(16)
  ) u_ram_16 (
      .clk(clk)
  );
  tb_prim_ram #(
      .WIDTH(32),
      .DEPTH(10)
  ) u_ram_10 (
      .clk(clk)
  );

  tb_prim_ram_ecc #(
      .WIDTH (24),
      .DEPTH (16),
      .COPIES(2)
  ) u_ram_ecc_two (
      .clk(clk)
  );
  tb_prim_ram_ecc #(
      .WIDTH (12),
      .DEPTH (10),
      .COPIES(1)
  ) u_ram_ecc_one (
      .clk(clk)
  );

  int errors;
  int checks;
  string first_failure;

  function automatic void collect(int bench_errors, int bench_checks, string bench_failure);
    errors += bench_errors;
    checks += bench_checks;
    if (first_failure == "") first_failure = bench_failure;
  endfunction

  initial begin
    cycles = 0;
    errors = 0;
    checks = 0;
    first_failure = "";
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_prim: test %s seed %0d", test_name, seed);

    // the benches drive their own inputs from time 1
    #1;

    case (test_name)
      "secded": begin
        u_secded_ctrl.run_secded();
        u_secded_header.run_secded();
        u_secded_payload.run_secded();
        u_secded_one.run_secded();
        u_secded_full.run_secded();
        collect(u_secded_ctrl.errors, u_secded_ctrl.checks, u_secded_ctrl.first_failure);
        collect(u_secded_header.errors, u_secded_header.checks, u_secded_header.first_failure);
        collect(u_secded_payload.errors, u_secded_payload.checks, u_secded_payload.first_failure);
        collect(u_secded_one.errors, u_secded_one.checks, u_secded_one.first_failure);
        collect(u_secded_full.errors, u_secded_full.checks, u_secded_full.first_failure);
      end
      "dual_select": begin
        u_secded_ctrl.run_dual_select();
        u_secded_header.run_dual_select();
        u_secded_payload.run_dual_select();
        collect(u_secded_ctrl.errors, u_secded_ctrl.checks, u_secded_ctrl.first_failure);
        collect(u_secded_header.errors, u_secded_header.checks, u_secded_header.first_failure);
        collect(u_secded_payload.errors, u_secded_payload.checks, u_secded_payload.first_failure);
      end
      "rr_arb": begin
        fork
          u_rr_1.run();
          u_rr_3.run();
          u_rr_8.run();
          u_rr_40.run();
        join
        collect(u_rr_1.errors, u_rr_1.checks, u_rr_1.first_failure);
        collect(u_rr_3.errors, u_rr_3.checks, u_rr_3.first_failure);
        collect(u_rr_8.errors, u_rr_8.checks, u_rr_8.first_failure);
        collect(u_rr_40.errors, u_rr_40.checks, u_rr_40.first_failure);
      end
      "age_arb": begin
        fork
          u_age_1.run();
          u_age_3.run();
          u_age_5.run();
          u_age_40.run();
        join
        collect(u_age_1.errors, u_age_1.checks, u_age_1.first_failure);
        collect(u_age_3.errors, u_age_3.checks, u_age_3.first_failure);
        collect(u_age_5.errors, u_age_5.checks, u_age_5.first_failure);
        collect(u_age_40.errors, u_age_40.checks, u_age_40.first_failure);
      end
      "fifo": begin
        fork
          u_fifo_1.run();
          u_fifo_2.run();
          u_fifo_5.run();
          u_fifo_16.run();
        join
        collect(u_fifo_1.errors, u_fifo_1.checks, u_fifo_1.first_failure);
        collect(u_fifo_2.errors, u_fifo_2.checks, u_fifo_2.first_failure);
        collect(u_fifo_5.errors, u_fifo_5.checks, u_fifo_5.first_failure);
        collect(u_fifo_16.errors, u_fifo_16.checks, u_fifo_16.first_failure);
      end
      "fifo_reset_edge": begin
        fork
          u_fifo_1.run(1'b1);
          u_fifo_2.run(1'b1);
          u_fifo_5.run(1'b1);
          u_fifo_16.run(1'b1);
        join
        collect(u_fifo_1.errors, u_fifo_1.checks, u_fifo_1.first_failure);
        collect(u_fifo_2.errors, u_fifo_2.checks, u_fifo_2.first_failure);
        collect(u_fifo_5.errors, u_fifo_5.checks, u_fifo_5.first_failure);
        collect(u_fifo_16.errors, u_fifo_16.checks, u_fifo_16.first_failure);
      end
      "skid": begin
        u_skid.run();
        collect(u_skid.errors, u_skid.checks, u_skid.first_failure);
      end
      "skid_reset_edge": begin
        u_skid.run(1'b1);
        collect(u_skid.errors, u_skid.checks, u_skid.first_failure);
      end
      "ram": begin
        fork
          u_ram_16.run();
          u_ram_10.run();
        join
        collect(u_ram_16.errors, u_ram_16.checks, u_ram_16.first_failure);
        collect(u_ram_10.errors, u_ram_10.checks, u_ram_10.first_failure);
      end
      "ram_ecc": begin
        u_ram_ecc_two.run();
        u_ram_ecc_one.run();
        collect(u_ram_ecc_two.errors, u_ram_ecc_two.checks, u_ram_ecc_two.first_failure);
        collect(u_ram_ecc_one.errors, u_ram_ecc_one.checks, u_ram_ecc_one.first_failure);
      end
      "ram_ecc_scrub": begin
        u_ram_ecc_two.run_scrub();
        u_ram_ecc_one.run_scrub();
        collect(u_ram_ecc_two.errors, u_ram_ecc_two.checks, u_ram_ecc_two.first_failure);
        collect(u_ram_ecc_one.errors, u_ram_ecc_one.checks, u_ram_ecc_one.first_failure);
      end
      default: begin
        $display("TEST FAILED: unknown test '%s'", test_name);
        $fatal(1);
      end
    endcase

    if (errors != 0) begin
      $display("TEST FAILED: %0d of %0d checks failed, first: %s", errors, checks, first_failure);
      $fatal(1);
    end
    if (checks == 0) begin
      $display("TEST FAILED: no checks ran");
      $fatal(1);
    end
    $display("%0d checks in %0d cycles", checks, cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
