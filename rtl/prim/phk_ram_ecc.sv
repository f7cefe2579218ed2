module phk_ram_ecc #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned COPIES = 2,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned CODE_W = WIDTH + phk_pkg::secded_check_w(WIDTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    input  logic              rd_check,
    output logic [ WIDTH-1:0] rd_data,
    output logic              rd_corrected,
    output logic              rd_double,
    output logic              rd_lost
);

  logic [CODE_W-1:0] store_code;
  logic [WIDTH-1:0] store_data;
  logic [ADDR_W-1:0] store_addr;
  logic [COPIES-1:0] store_en;
  logic [COPIES-1:0][CODE_W-1:0] copy_code;
  logic [COPIES-1:0][WIDTH-1:0] copy_data;
  logic [COPIES-1:0] copy_single;
  logic [COPIES-1:0] copy_double;

  // write-back of a damaged word
  logic scrub_pending;
  logic [ADDR_W-1:0] scrub_addr;
  logic [COPIES-1:0] scrub_copies;
  logic [WIDTH-1:0] scrub_data;
  logic scrub_write;
  logic scrub_start;
  logic [ADDR_W-1:0] read_addr;
  logic read_overwritten;
  logic [COPIES-1:0] read_held;
  logic [WIDTH-1:0] read_held_data;
  logic [COPIES-1:0] held;
  logic [COPIES-1:0] fresh;
  logic pending_now;
  logic pending_read;
  logic [WIDTH-1:0] decoded;

  if (COPIES < 1) begin : gen_copies_check
    $error("phk_ram_ecc needs at least one copy");
  end

  // The functional write always takes the port, and a write-back waits for a free cycle. The
  // write-back is held off in reset, when its register still holds its power-up value.
  assign scrub_write = rst_n && scrub_pending && !wr_en;
  assign store_addr = wr_en ? wr_addr : scrub_addr;
  assign store_data = wr_en ? wr_data : scrub_data;

  phk_secded_enc #(
      .DATA_BITS(WIDTH)
  ) u_enc (
      .data(store_data),
      .code(store_code)
  );

  for (genvar copy = 0; copy < COPIES; copy++) begin : gen_copy
    // verilator lint_off UNUSEDSIGNAL
    // the write-back re-encodes the chosen data instead
    logic [CODE_W-1:0] code_fixed;
    // verilator lint_on UNUSEDSIGNAL

    assign store_en[copy] = wr_en || (scrub_write && scrub_copies[copy]);

    phk_ram_1r1w #(
        .WIDTH        (CODE_W),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (store_en[copy]),
        .wr_addr(store_addr),
        .wr_data(store_code),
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
    decoded = copy_data[0];
    for (int copy = COPIES - 1; copy >= 0; copy--) begin
      if (!copy_double[copy]) decoded = copy_data[copy];
    end
  end

  // read side of the write-back
  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_addr <= rd_addr;
      read_overwritten <= wr_en && (wr_addr == rd_addr);
      read_held <= (scrub_pending && (scrub_addr == rd_addr)) ? scrub_copies : '0;
      read_held_data <= scrub_data;
    end
  end

  // A copy whose write-back is pending, or was written or cancelled in the read cycle, still
  // returns the old word, and its error has been reported already. The word itself is taken
  // from the write-back, so a copy damaged again meanwhile does not lose it. The value is
  // kept from the read cycle, because a write-back done then can be replaced at once.
  assign pending_now = scrub_pending && (scrub_addr == read_addr);
  assign pending_read = (read_held != '0);
  assign held = read_held | (pending_now ? scrub_copies : '0);
  assign fresh = (copy_single | copy_double) & ~held;

  always_comb begin
    rd_data = decoded;
    if (pending_read) rd_data = read_held_data;
    else if (pending_now) rd_data = scrub_data;
  end

  assign rd_lost = (&copy_double) && !pending_read && !pending_now;
  assign rd_corrected = |(copy_single & ~held);
  assign rd_double = |(copy_double & ~held) || rd_lost;

  // A word written in the read cycle or in this cycle already holds newer data, so it is
  // never written back. A new error in the word that waits joins its write-back.
  assign scrub_start = rd_check && (fresh != '0) && !rd_lost && !read_overwritten &&
      !(wr_en && (wr_addr == read_addr)) &&
      (!scrub_pending || !wr_en || (wr_addr == scrub_addr) || pending_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_pending <= 1'b0;
    end else if (scrub_start) begin
      scrub_pending <= 1'b1;
    end else if (!wr_en || (wr_addr == scrub_addr)) begin
      scrub_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_start) begin
      scrub_addr   <= read_addr;
      scrub_copies <= (pending_now && !scrub_write) ? (scrub_copies | fresh) : fresh;
      scrub_data   <= rd_data;
    end
  end

endmodule
