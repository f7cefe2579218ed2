module tb_csr_fair_on;
  import phk_pkg::*;

  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam int unsigned NODES = MESH_X * MESH_Y;

  logic clk = 1'b0;
  logic rst_n;
  logic irq;

  always #5 clk = ~clk;

  phk_apb_if apb ();
  phk_csr_if tiles[NODES] ();

  phk_csr #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb),
      .tiles(tiles),
      .irq  (irq)
  );

  // tile side left quiet
  for (genvar node = 0; node < NODES; node++) begin : gen_tile
    assign tiles[node].rd_ack = 1'b0;
    assign tiles[node].rd_data = '0;
    assign tiles[node].err_seen = '0;
    assign tiles[node].err_first = '0;
  end

  logic [NODES-1:0] fair_on;
  logic [NODES-1:0] fair_set;

  for (genvar node = 0; node < NODES; node++) begin : gen_probe
    assign fair_on[node] = tiles[node].cfg.fair_on;
    assign fair_set[node] = (tiles[node].cfg.fair_period != '0) &&
        (tiles[node].cfg.fair_window != '0);
  end

  task automatic apb_write(logic [APB_ADDR_W-1:0] address, logic [31:0] data);
    @(negedge clk);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = address;
    apb.pwdata = data;
    apb.pstrb = '1;
    @(negedge clk);
    apb.penable = 1'b1;
    do @(posedge clk); while (!apb.pready);
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  int errors = 0;

  task automatic expect_bit(string when);
    repeat (2) @(negedge clk);
    $display("%s: FAIR fields give %b, cfg.fair_on of the 16 tiles reads %b", when, fair_set[0],
             fair_on);
    if (fair_on !== {NODES{fair_set[0]}}) errors++;
  endtask

  initial begin
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    expect_bit("after reset");
    apb_write(REG_FAIR, 32'h0000_0000);
    expect_bit("FAIR 0x00000000");
    apb_write(REG_FAIR, 32'h0040_0030);
    expect_bit("FAIR 0x00400030");
    if (errors != 0) begin
      $display("TEST FAILED: cfg.fair_on does not follow FAIR in %0d of 3 checks", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
