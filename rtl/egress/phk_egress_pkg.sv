package phk_egress_pkg;
  import phk_pkg::*;

  localparam int unsigned DESC_W = $clog2(DESCRIPTORS);
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_FLITS);
  localparam int unsigned PAGE_COUNT_W = PAGE_W + 1;
  localparam int unsigned OFFSET_W = $clog2(PAGE_FLITS);
  localparam int unsigned LANDING_ADDR_W = $clog2(NUM_VCS * VC_DEPTH);
  localparam int unsigned SLOT_W = $clog2(VC_DEPTH);
  localparam int unsigned BEAT_DEPTH = 4;

  // side fields of a landed flit, corrected on arrival; the payload stays in its own RAM
  typedef struct packed {
    ctrl_t             ctrl;
    header_t           hdr;
    logic [PAGE_W-1:0] pages;
  } landing_entry_t;

  // landing side word, with the header and control fields kept as two coded copies
  typedef struct packed {
    ctrl_code_t   ctrl_a;
    ctrl_code_t   ctrl_b;
    header_code_t hdr_a;
    header_code_t hdr_b;
  } landing_word_t;

  // A dropped entry is retired by the reader instead of sent, a fenced one for a flow fenced at
  // this port, and a whole entry is a one-flit packet that took the bypass. The declared length
  // is what the class tiers charge.
  typedef struct packed {
    logic              bypass;
    logic              whole;
    logic              drop;
    logic              fenced;
    logic [LEN_W-1:0]  len;
    logic [DESC_W-1:0] desc;
  } ready_entry_t;

  // beat between the store read and the output register
  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic [BYTES_W-1:0] bytes;
    logic               last;
    logic               error;
    logic [NODE_W-1:0]  src;
    logic [CLASS_W-1:0] cls;
  } beat_t;

  function automatic logic [PAGE_W-1:0] pages_for(logic [LEN_W-1:0] len);
    logic [LEN_W:0] rounded;
    rounded = {1'b0, len} + (LEN_W + 1)'(PAGE_FLITS - 1);
    return PAGE_W'(rounded >> OFFSET_W);
  endfunction

  // a shift past the width leaves every bit set, so 32 bytes give a full keep
  function automatic logic [KEEP_W-1:0] keep_for(logic [BYTES_W-1:0] bytes);
    return ~({KEEP_W{1'b1}} << bytes);
  endfunction

endpackage
