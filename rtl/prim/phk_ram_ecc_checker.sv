module phk_ram_ecc_checker #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned COPIES = 2
) (
    input logic                         clk,
    input logic                         rd_en,
    input logic [COPIES-1:0][WIDTH-1:0] copy_data,
    input logic [COPIES-1:0]            copy_double,
    input logic                         rd_corrected,
    input logic                         rd_double,
    input logic                         rd_lost
);

  logic read_q;
  logic agree;

  // Unwritten words decode to anything, so only the flags themselves are checked without a
  // read. A caller qualifies the reports with its own valid state.
  always_ff @(posedge clk) read_q <= rd_en;

  always_comb begin
    agree = 1'b1;
    for (int copy = 1; copy < COPIES; copy++) begin
      if (copy_data[copy] != copy_data[0]) agree = 1'b0;
    end
  end

  assert property (@(posedge clk) rd_lost |-> rd_double)
  else $error("phk_ram_ecc: word lost without a double error");

  assert property (@(posedge clk) rd_double |-> copy_double != '0)
  else $error("phk_ram_ecc: double error with every copy clean");

  assert property (@(posedge clk) read_q && !rd_double && !rd_corrected |-> agree)
  else $error("phk_ram_ecc: clean copies differ");

endmodule

bind phk_ram_ecc phk_ram_ecc_checker #(
    .WIDTH (WIDTH),
    .COPIES(COPIES)
) u_ram_ecc_checker (
    .clk         (clk),
    .rd_en       (rd_en),
    .copy_data   (copy_data),
    .copy_double (copy_double),
    .rd_corrected(rd_corrected),
    .rd_double   (rd_double),
    .rd_lost     (rd_lost)
);
