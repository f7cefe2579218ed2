module phk_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    // a table that fits a macro better than flops can ask for one with 0
    parameter int unsigned FLOP_MAX_BITS = 4096,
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

  // register-file macros of the platform, area in um2 from their liberty files
  localparam int unsigned NUM_MACROS = 3;
  localparam int unsigned MACRO_DEPTHS[NUM_MACROS] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTHS[NUM_MACROS] = '{46, 64, 64};
  localparam int unsigned MACRO_AREAS[NUM_MACROS] = '{82, 229, 275};

  function automatic int unsigned macro_count(int unsigned index);
    return ((DEPTH + MACRO_DEPTHS[index] - 1) / MACRO_DEPTHS[index]) *
        ((WIDTH + MACRO_WIDTHS[index] - 1) / MACRO_WIDTHS[index]);
  endfunction

  function automatic int unsigned smallest_macro();
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < NUM_MACROS; index++) begin
      if (macro_count(index) * MACRO_AREAS[index] < macro_count(best) * MACRO_AREAS[best]) begin
        best = index;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin : gen_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) memory[wr_addr] <= wr_data;
      if (rd_en) rd_data <= memory[rd_addr];
    end
  end else begin : gen_macros
    localparam int unsigned MACRO = smallest_macro();
    localparam int unsigned MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned BANK_W = BANKS > 1 ? $clog2(BANKS) : 1;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = COLUMNS * MACRO_WIDTH;

    logic [  BANK_W-1:0]               wr_bank;
    logic [  BANK_W-1:0]               rd_bank;
    logic [  BANK_W-1:0]               rd_bank_q;
    logic [   ROW_W-1:0]               wr_row;
    logic [   ROW_W-1:0]               rd_row;
    logic [PADDED_W-1:0]               wr_word;
    logic [   BANKS-1:0][PADDED_W-1:0] bank_word;

    // bank and row split
    if (BANKS > 1) begin : gen_banked
      assign wr_bank = BANK_W'(wr_addr >> ROW_W);
      assign rd_bank = BANK_W'(rd_addr >> ROW_W);
      assign wr_row  = wr_addr[ROW_W-1:0];
      assign rd_row  = rd_addr[ROW_W-1:0];
    end else begin : gen_single
      assign wr_bank = '0;
      assign rd_bank = '0;
      assign wr_row  = ROW_W'(wr_addr);
      assign rd_row  = ROW_W'(rd_addr);
    end

    assign wr_word = PADDED_W'(wr_data);

    // The register-file read port is taken to hold its output while ren_in is low and
    // to return old data on a same-row write, as the behavioural model does. The fake
    // macros come with no simulation model that says otherwise.
    always_ff @(posedge clk) begin
      if (rd_en) rd_bank_q <= rd_bank;
    end

    assign rd_data = bank_word[rd_bank_q][WIDTH-1:0];

    // macro array
    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      logic bank_wr_en;
      logic bank_rd_en;

      assign bank_wr_en = wr_en && wr_bank == BANK_W'(bank);
      assign bank_rd_en = rd_en && rd_bank == BANK_W'(bank);

      for (genvar column = 0; column < COLUMNS; column++) begin : gen_column
        if (MACRO_DEPTH == 32) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_row),
              .rdata_out(bank_word[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_row),
              .wdata_in (wr_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO_DEPTH == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_row),
              .rdata_out(bank_word[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_row),
              .wdata_in (wr_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (bank_rd_en),
              .raddr_in (rd_row),
              .rdata_out(bank_word[bank][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (bank_wr_en),
              .waddr_in (wr_row),
              .wdata_in (wr_word[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end

endmodule
