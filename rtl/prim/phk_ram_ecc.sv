module phk_ram_ecc #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned COPIES = 2,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned CODE_W = WIDTH + phk_pkg::secded_check_w(WIDTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    output logic              rd_corrected,
    output logic              rd_double,
    output logic              rd_lost
);

  logic [CODE_W-1:0] wr_code;
  logic [COPIES-1:0][CODE_W-1:0] copy_code;
  logic [COPIES-1:0][WIDTH-1:0] copy_data;
  logic [COPIES-1:0] copy_single;
  logic [COPIES-1:0] copy_double;

  if (COPIES < 1) begin : gen_copies_check
    $error("phk_ram_ecc needs at least one copy");
  end

  phk_secded_enc #(
      .DATA_BITS(WIDTH)
  ) u_enc (
      .data(wr_data),
      .code(wr_code)
  );

  // copies with the same writes
  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
    // verilator lint_off UNUSEDSIGNAL
    // the corrected check bits are not stored back
    logic [CODE_W-1:0] code_fixed;
    // verilator lint_on UNUSEDSIGNAL

    phk_ram_1r1w #(
        .WIDTH        (CODE_W),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_code),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(copy_code[copy])
    );

    phk_secded_dec #(
        .DATA_BITS(WIDTH)
    ) u_dec (
        .code      (copy_code[copy]),
        .data      (copy_data[copy]),
        .code_fixed(code_fixed),
        .single_err(copy_single[copy]),
        .double_err(copy_double[copy])
    );
  end

  // first copy that decodes
  always_comb begin
    rd_data = copy_data[0];
    for (int copy = COPIES - 1; copy >= 0; copy--) begin
      if (!copy_double[copy]) rd_data = copy_data[copy];
    end
  end

  assign rd_corrected = |copy_single;
  assign rd_double = |copy_double;
  assign rd_lost = &copy_double;

endmodule
