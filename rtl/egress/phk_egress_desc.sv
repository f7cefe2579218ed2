module phk_egress_desc
  import phk_pkg::*;
  import phk_egress_pkg::*;
#(
    parameter int unsigned DESCS = DESCRIPTORS
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           phk_egress_init_if.tables                init,
           phk_egress_progress_if.rx                progress,
           phk_egress_ready_if.tables               ready,
           phk_egress_lookup_if.tables              lookup,
    output logic                       [       1:0] table_corrected,
    output logic                       [       1:0] table_double,
    output logic                       [       1:0] table_lost,
    output logic                       [PAGE_W-1:0] record_first,
    output logic                       [PAGE_W-1:0] record_last
);

  typedef struct packed {
    logic [PAGE_W-1:0]  pages;
    logic [NODE_W-1:0]  src;
    logic [CLASS_W-1:0] cls;
  } static_t;

  typedef struct packed {
    logic [PAGE_W-1:0] first_page;
    logic [PAGE_W-1:0] last_page;
    logic [LEN_W-1:0]  written;
    logic              complete;
    logic              error;
    logic              error_tail;
  } progress_t;

  static_t init_word;
  static_t static_read;
  static_t static_last_q;
  progress_t progress_word;
  progress_t progress_read;
  progress_t progress_last_q;
  progress_t progress_seen;
  logic [DESCS-1:0] written_q;
  logic init_last_q;
  logic [DESC_W-1:0] init_last_desc_q;
  logic progress_last_valid_q;
  logic read_last_valid_q;
  logic [DESC_W-1:0] read_last_desc_q;
  logic [DESC_W-1:0] progress_last_desc_q;
  logic init_hit;
  logic progress_hit;
  logic progress_now;

  assign init_word = '{pages: init.pages, src: init.src, cls: init.cls};
  assign progress_word = '{
          first_page: progress.first_page,
          last_page: progress.page,
          written: progress.written,
          complete: progress.tail,
          error: progress.error,
          error_tail: progress.error_tail
      };

  // The tables are read a cycle ahead for the entry that will head the ready queue, and a
  // write in that cycle is forwarded because the RAM returns the old word. The enables are
  // held low in reset, when the queue and the writer are not yet cleared.
  logic [1:0] read_checked;
  logic [1:0] read_corrected;
  logic [1:0] read_double;
  logic [1:0] read_lost;

  // Words the reader needs to retire a packet whose table word is lost. They are kept in
  // one SECDED copy and used only after such a loss, so their errors are corrected but
  // neither counted nor written back. The next init or progress write replaces the word.
  localparam int unsigned CHAIN_CODE_W = 2 * PAGE_W + secded_check_w(2 * PAGE_W);

  logic [2*PAGE_W-1:0] chain_word;
  logic [CHAIN_CODE_W-1:0] chain_code;
  logic [CHAIN_CODE_W-1:0] chain_read;
  // verilator lint_off UNUSEDSIGNAL
  // the error flags are for the checker and the testbench, and nothing is written back
  logic [CHAIN_CODE_W-1:0] chain_fixed;
  logic record_single;
  logic record_double;
  // verilator lint_on UNUSEDSIGNAL

  phk_ram_ecc #(
      .WIDTH        ($bits(static_t)),
      .DEPTH        (DESCS),
      .FLOP_MAX_BITS(0)
  ) u_static (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && init.valid),
      .wr_addr     (init.desc),
      .wr_data     (init_word),
      .rd_en       (rst_n && ready.next_valid),
      .rd_addr     (ready.next.desc),
      .rd_data     (static_read),
      .rd_check    (read_checked[0]),
      .rd_corrected(read_corrected[0]),
      .rd_double   (read_double[0]),
      .rd_lost     (read_lost[0])
  );

  phk_ram_ecc #(
      .WIDTH        ($bits(progress_t)),
      .DEPTH        (DESCS),
      .FLOP_MAX_BITS(0)
  ) u_progress (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && progress.valid),
      .wr_addr     (progress.desc),
      .wr_data     (progress_word),
      .rd_en       (rst_n && ready.next_valid),
      .rd_addr     (ready.next.desc),
      .rd_data     (progress_read),
      .rd_check    (read_checked[1]),
      .rd_corrected(read_corrected[1]),
      .rd_double   (read_double[1]),
      .rd_lost     (read_lost[1])
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_last_q <= 1'b0;
      progress_last_valid_q <= 1'b0;
    end else begin
      init_last_q <= init.valid;
      progress_last_valid_q <= progress.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_last_valid_q <= 1'b0;
    end else begin
      read_last_valid_q <= ready.next_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_last_desc_q <= ready.next.desc;
    init_last_desc_q <= init.desc;
    static_last_q <= init_word;
    progress_last_desc_q <= progress.desc;
    progress_last_q <= progress_word;
  end

  assign init_hit = init_last_q && (init_last_desc_q == lookup.desc);

  // A head pushed into an empty ready queue is not read ahead. Its words are current only if
  // it was initialized in the last cycle, and otherwise the reader waits a cycle for the read.
  assign lookup.valid = init_hit || (read_last_valid_q && (read_last_desc_q == lookup.desc));
  assign progress_hit = progress_last_valid_q && (progress_last_desc_q == lookup.desc);

  // a descriptor handed out has no progress until its first flit is stored
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (progress.valid) begin
        written_q[progress.desc] <= 1'b1;
      end
      if (init.valid) begin
        written_q[init.desc] <= 1'b0;
      end
    end
  end

  always_comb begin
    progress_seen = progress_hit ? progress_last_q : progress_read;
    if (!written_q[lookup.desc]) begin
      progress_seen = '0;
    end
  end

  // The same words are read again while a head waits, so errors count only when the reader
  // takes the head, and only for words that came from the RAM.

  // A progress word for the head in the take cycle replaces the read, which then finds
  // nothing, including a loss of both copies.
  assign progress_now = progress.valid && (progress.desc == lookup.desc);

  assign read_checked = {
    lookup.used && written_q[lookup.desc] && !progress_hit && !progress_now,
    lookup.used && !init_hit
  };
  assign table_corrected = read_checked & read_corrected;
  assign table_double = read_checked & read_double;
  assign table_lost = read_checked & read_lost;

  // loss record
  assign chain_word = {progress.first_page, progress.page};

  phk_secded_enc #(
      .DATA_BITS(2 * PAGE_W)
  ) u_chain_enc (
      .data(chain_word),
      .code(chain_code)
  );

  phk_ram_1r1w #(
      .WIDTH        (CHAIN_CODE_W),
      .DEPTH        (DESCS),
      .FLOP_MAX_BITS(0)
  ) u_chain (
      .clk    (clk),
      .wr_en  (rst_n && progress.valid),
      .wr_addr(progress.desc),
      .wr_data(chain_code),
      .rd_en  (rst_n && ready.next_valid),
      .rd_addr(ready.next.desc),
      .rd_data(chain_read)
  );

  phk_secded_dec #(
      .DATA_BITS(2 * PAGE_W)
  ) u_chain_dec (
      .code      (chain_read),
      .data      ({record_first, record_last}),
      .code_fixed(chain_fixed),
      .single_err(record_single),
      .double_err(record_double)
  );

  assign lookup.first_page = progress_seen.first_page;
  assign lookup.last_page = progress_seen.last_page;
  assign lookup.written = progress_seen.written;
  assign lookup.complete = progress_seen.complete;
  assign lookup.error = progress_seen.error;
  assign lookup.error_tail = progress_seen.error_tail;
  assign lookup.pages = init_hit ? static_last_q.pages : static_read.pages;
  assign lookup.src = init_hit ? static_last_q.src : static_read.src;
  assign lookup.cls = init_hit ? static_last_q.cls : static_read.cls;

endmodule
