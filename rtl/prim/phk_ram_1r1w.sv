module phk_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    // verilator lint_off UNUSEDPARAM
    // only the macro wrappers of a PDK use it
    parameter int unsigned FLOP_MAX_BITS = 4096,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  logic [WIDTH-1:0] memory[DEPTH];

  if (DEPTH < 2) begin : gen_depth_check
    $error("phk_ram_1r1w needs DEPTH of at least two");
  end

`ifdef PHK_SIM_FAULTS
  `include "phk_ram_fault.svh"
`endif

  always_ff @(posedge clk) begin
    if (wr_en) begin
`ifdef PHK_SIM_FAULTS
      memory[wr_addr] <= with_faults(wr_data);
`else
      memory[wr_addr] <= wr_data;
`endif
    end
  end

  // registered read, old data on a write to the same address
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= memory[rd_addr];
    end
  end

endmodule
