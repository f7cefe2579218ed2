module phk_ram_ecc_checker #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned COPIES = 2,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         wr_en,
    input logic [ADDR_W-1:0]            wr_addr,
    input logic [ WIDTH-1:0]            wr_data,
    input logic                         rd_en,
    input logic [ADDR_W-1:0]            rd_addr,
    input logic                         rd_check,
    input logic                         scrub_write,
    input logic [ADDR_W-1:0]            scrub_addr,
    input logic [ WIDTH-1:0]            scrub_data,
    input logic [COPIES-1:0][WIDTH-1:0] copy_data,
    input logic [COPIES-1:0]            copy_single,
    input logic [COPIES-1:0]            copy_double,
    input logic                         rd_double,
    input logic                         rd_lost
);

  logic             read_q;
  logic             read_any_q;
  logic             agree;
  logic [DEPTH-1:0] written;
  logic [WIDTH-1:0] last_value[DEPTH];

  // Unwritten words decode to anything, so the copies are compared only on words written
  // since the start of the run. A caller qualifies the reports with its own valid state.
  // The checker has no reset, so its written map starts from an initial block and is
  // updated in a plain always block beside it.
  initial begin
    written = '0;
    read_q = 1'b0;
    read_any_q = 1'b0;
  end

  always @(posedge clk) begin
    read_q <= rd_en && written[rd_addr];
    read_any_q <= rd_en;
    if (wr_en) begin
      written[wr_addr] <= 1'b1;
      last_value[wr_addr] <= wr_data;
    end
  end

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

  assert property (@(posedge clk) read_q && (copy_single == '0) && (copy_double == '0) |-> agree)
  else $error("phk_ram_ecc: clean copies differ");

  assert property (@(posedge clk) disable iff (!rst_n) rd_check |-> read_any_q)
  else $error("phk_ram_ecc: read checked without a read");

  // a write-back must carry the newest value of its word
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_write |-> written[scrub_addr] && (scrub_data == last_value[scrub_addr]))
  else $error("phk_ram_ecc: write-back of a stale or unwritten word");

endmodule

bind phk_ram_ecc phk_ram_ecc_checker #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .COPIES(COPIES)
) u_ram_ecc_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .wr_en       (wr_en),
    .wr_addr     (wr_addr),
    .wr_data     (wr_data),
    .rd_en       (rd_en),
    .rd_addr     (rd_addr),
    .rd_check    (rd_check),
    .scrub_write (scrub_write),
    .scrub_addr  (scrub_addr),
    .scrub_data  (scrub_data),
    .copy_data   (copy_data),
    .copy_single (copy_single),
    .copy_double (copy_double),
    .rd_double   (rd_double),
    .rd_lost     (rd_lost)
);
