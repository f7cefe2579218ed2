// The tile is a compiled library, so a stored copy of a state table word is damaged in place
// from inside it, under the control of the test through DPI.
module phk_state_poke #(
    parameter int COPIES = 2
) (
    input logic clk,
    input logic wr_en,
    input logic [31:0] wr_addr,
    input logic rd_en,
    input logic [31:0] rd_addr,
    input logic pending
);

  import "DPI-C" function int phk_state_poke_add(input string path);
  import "DPI-C" function int phk_state_poke_step(
    input int handle,
    input bit wr_en,
    input int wr_addr,
    input bit rd_en,
    input int rd_addr,
    input bit pending,
    output int copy,
    output int addr,
    output int flip_a,
    output int flip_b
  );

  int handle;

  initial handle = phk_state_poke_add($sformatf("%m"));

  if (COPIES > 1) begin : gen_poke
    always @(posedge clk) begin
      int copy;
      int addr;
      int flip_a;
      int flip_b;
      if (phk_state_poke_step(handle, wr_en === 1'b1, int'(wr_addr), rd_en === 1'b1, int'(rd_addr),
                              pending === 1'b1, copy, addr, flip_a, flip_b) != 0) begin
        if (copy == 0) begin
          gen_copy[0].u_ram.memory[addr][flip_a] = !gen_copy[0].u_ram.memory[addr][flip_a];
          gen_copy[0].u_ram.memory[addr][flip_b] = !gen_copy[0].u_ram.memory[addr][flip_b];
        end else begin
          gen_copy[1].u_ram.memory[addr][flip_a] = !gen_copy[1].u_ram.memory[addr][flip_a];
          gen_copy[1].u_ram.memory[addr][flip_b] = !gen_copy[1].u_ram.memory[addr][flip_b];
        end
      end
    end
  end

endmodule

bind phk_ram_ecc phk_state_poke #(
    .COPIES(COPIES)
) u_state_poke (
    .clk(clk),
    .wr_en(wr_en),
    .wr_addr(32'(wr_addr)),
    .rd_en(rd_en),
    .rd_addr(32'(rd_addr)),
    .pending(scrub_pending)
);
