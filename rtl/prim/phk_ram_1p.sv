module phk_ram_1p #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] memory[DEPTH];

  if (DEPTH < 2) begin : gen_depth_check
    $error("phk_ram_1p needs DEPTH of at least two");
  end

`ifdef PHK_SIM_FAULTS
  `include "phk_ram_fault.svh"
`endif

  // rdata holds through writes and idle cycles
  always_ff @(posedge clk) begin
    if (en && we) begin
`ifdef PHK_SIM_FAULTS
      memory[addr] <= with_faults(wdata);
`else
      memory[addr] <= wdata;
`endif
    end
    if (en && !we) begin
      rdata <= memory[addr];
    end
  end

endmodule
