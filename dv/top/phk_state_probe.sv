// The tile is a compiled library, so the reads and their ECC flags of every state table RAM
// are passed out through DPI, with the RAM named by its instance path.
module phk_state_probe #(
    parameter int CODE_W = 1
) (
    input logic clk,
    input logic wr_en,
    input logic rd_en,
    input logic rd_corrected,
    input logic rd_double,
    input logic rd_lost
);

  import "DPI-C" function int phk_state_ram_add(input string path, input int width);
  import "DPI-C" function void phk_state_ram_seen(
    input int handle,
    input bit wr_en,
    input bit rd_en,
    input bit corrected,
    input bit double_bit,
    input bit lost
  );

  int handle;

  initial handle = phk_state_ram_add($sformatf("%m"), CODE_W);

  always @(posedge clk)
    if (wr_en === 1'b1 || rd_en === 1'b1 || rd_corrected === 1'b1 || rd_double === 1'b1 || rd_lost === 1'b1)
      phk_state_ram_seen(handle, wr_en === 1'b1, rd_en === 1'b1, rd_corrected === 1'b1,
                         rd_double === 1'b1, rd_lost === 1'b1);

endmodule

bind phk_ram_ecc phk_state_probe #(
    .CODE_W(CODE_W)
) u_state_probe (
    .clk(clk),
    .wr_en(wr_en),
    .rd_en(rd_en),
    .rd_corrected(rd_corrected),
    .rd_double(rd_double),
    .rd_lost(rd_lost)
);
