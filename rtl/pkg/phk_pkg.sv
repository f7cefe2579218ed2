package phk_pkg;

  // fabric geometry
  localparam int unsigned MAX_NODES = 64;
  localparam int unsigned NODE_W = 6;
  localparam int unsigned TUSER_DEST_W = 8;
  localparam int unsigned TUSER_CLASS_W = 3;

  // router ports
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned PORT_W = 3;

  typedef enum logic [PORT_W-1:0] {
    PORT_LOCAL = 3'd0,
    PORT_EAST  = 3'd1,
    PORT_WEST  = 3'd2,
    PORT_NORTH = 3'd3,
    PORT_SOUTH = 3'd4
  } port_e;

  // classes and virtual channels
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned NUM_VCS = 2 * NUM_CLASSES;
  localparam int unsigned VC_W = 3;
  localparam int unsigned VC_DEPTH = 16;

  // frames and flits
  localparam int unsigned DATA_W = 256;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned BYTES_W = 6;
  localparam int unsigned MAX_FRAME_BYTES = 9216;
  localparam int unsigned MAX_FLITS = MAX_FRAME_BYTES / KEEP_W;
  localparam int unsigned BYTE_LEN_W = 14;
  localparam int unsigned LEN_W = 9;
  localparam int unsigned SEQ_W = 12;
  localparam int unsigned TIME_W = 16;

  // age seen by the switch allocator, in epochs of 2**AGE_SHIFT cycles, less AGE_HOP
  // epochs for every hop taken
  localparam int unsigned AGE_SHIFT = 4;
  localparam int unsigned AGE_HOP = 2;
  localparam int unsigned AGE_W = 11;
  localparam int unsigned EPOCH_W = TIME_W - AGE_SHIFT;
  localparam int unsigned AGE_BAND_W = 7;
  localparam logic [EPOCH_W-1:0] AGE_TOP = EPOCH_W'((1 << AGE_W) - 1);

  // reorder store
  localparam int unsigned STORE_FLITS = 1024;
  localparam int unsigned PAGE_FLITS = 4;
  localparam int unsigned STORE_PAGES = STORE_FLITS / PAGE_FLITS;
  localparam int unsigned PAGE_W = 8;

  // space held by sources at each destination, in pages
  localparam int unsigned DESCRIPTORS = 128;
  localparam int unsigned DESC_INDEX_W = $clog2(DESCRIPTORS);
  localparam int unsigned MIN_COST_PAGES = 2;
  localparam int unsigned MAX_COST_PAGES = (MAX_FLITS + PAGE_FLITS - 1) / PAGE_FLITS;
  localparam int unsigned OWN_SHARE_PAGES = 2;
  localparam int unsigned SPACE_W = PAGE_W + 1;

  // register fields
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned RATE_W = 8;
  localparam int unsigned BURST_W = 12;
  localparam int unsigned STALL_W = 20;
  localparam int unsigned GAP_W = 8;
  localparam int unsigned NUM_COUNTERS = 16;
  localparam int unsigned COUNTER_IDX_W = 5;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned INC_W = 3;
  localparam int unsigned DETAIL_W = 16;
  localparam int unsigned FAIR_PERIOD_W = 12;
  localparam int unsigned FAIR_WINDOW_W = 7;

  function automatic int unsigned secded_check_w(int unsigned data_bits);
    int unsigned hamming;
    hamming = 1;
    while ((1 << hamming) < data_bits + hamming + 1) hamming++;
    return hamming + 1;
  endfunction

  // standing share of every other source, and the pool left for leases
  function automatic int unsigned share_pages(int unsigned nodes);
    return (STORE_PAGES - MAX_COST_PAGES - OWN_SHARE_PAGES) / (nodes - 1);
  endfunction

  function automatic int unsigned pool_pages(int unsigned nodes);
    return STORE_PAGES - (nodes - 1) * share_pages(nodes) - OWN_SHARE_PAGES;
  endfunction

  function automatic logic [PAGE_W-1:0] cost_pages(logic [LEN_W-1:0] len);
    logic [LEN_W-1:0] pages;
    pages = (len + LEN_W'(PAGE_FLITS - 1)) >> $clog2(PAGE_FLITS);
    return (pages < LEN_W'(MIN_COST_PAGES)) ? PAGE_W'(MIN_COST_PAGES) : PAGE_W'(pages);
  endfunction

  // flit type: bit 0 head, bit 1 tail
  typedef enum logic [1:0] {
    FLIT_BODY      = 2'b00,
    FLIT_HEAD      = 2'b01,
    FLIT_TAIL      = 2'b10,
    FLIT_HEAD_TAIL = 2'b11
  } flit_type_e;

  typedef enum logic {
    MODE_OPEN    = 1'b0,
    MODE_ORDERED = 1'b1
  } mode_e;

  typedef enum logic [1:0] {
    DIR_NONE  = 2'b00,
    DIR_PLUS  = 2'b01,
    DIR_MINUS = 2'b10
  } dir_e;

  // lookahead route: direction still to travel at the router that reads it
  typedef struct packed {
    dir_e dx;
    dir_e dy;
  } route_t;

  // fields kept as two copies with independent check bits on every flit
  typedef struct packed {
    flit_type_e ftype;
    logic       poison;
    logic       error;
  } ctrl_t;

  // head fields kept as two copies with independent check bits
  typedef struct packed {
    logic [NODE_W-1:0]  dest;
    logic [NODE_W-1:0]  src;
    logic [CLASS_W-1:0] cls;
    logic [SEQ_W-1:0]   seq;
    logic [LEN_W-1:0]   len;
    logic               epoch;
    mode_e              mode;
    route_t             route;
  } header_t;

  // payload word: data and valid byte count of the beat (1 to 32)
  typedef struct packed {
    logic [BYTES_W-1:0] bytes;
    logic [DATA_W-1:0]  data;
  } payload_t;

  localparam int unsigned CTRL_W = $bits(ctrl_t);
  localparam int unsigned HEADER_W = $bits(header_t);
  localparam int unsigned PAYLOAD_W = $bits(payload_t);
  localparam int unsigned CTRL_CODE_W = CTRL_W + secded_check_w(CTRL_W);
  localparam int unsigned HEADER_CODE_W = HEADER_W + secded_check_w(HEADER_W);
  localparam int unsigned PAYLOAD_CODE_W = PAYLOAD_W + secded_check_w(PAYLOAD_W);

  // coded words are {check bits, data bits}, so data reads straight from the low bits
  typedef logic [CTRL_CODE_W-1:0] ctrl_code_t;
  typedef logic [HEADER_CODE_W-1:0] header_code_t;
  typedef logic [PAYLOAD_CODE_W-1:0] payload_code_t;

  // flit as carried on links
  typedef struct packed {
    ctrl_code_t         ctrl_a;
    ctrl_code_t         ctrl_b;
    header_code_t       hdr_a;
    header_code_t       hdr_b;
    logic [EPOCH_W-1:0] birth;
    logic [AGE_W-1:0]   level;
    payload_code_t      payload;
  } flit_t;

  localparam int unsigned FLIT_W = $bits(flit_t);

  // flit as stored in router buffers, without the link age level
  typedef struct packed {
    ctrl_code_t         ctrl_a;
    ctrl_code_t         ctrl_b;
    header_code_t       hdr_a;
    header_code_t       hdr_b;
    logic [EPOCH_W-1:0] birth;
    payload_code_t      payload;
  } stored_flit_t;

  localparam int unsigned STORED_FLIT_W = $bits(stored_flit_t);

  // fields the allocator reads from the front flit of a vc
  typedef struct packed {
    flit_type_e ftype;
    logic       ordered;
    route_t     route;
  } side_t;

  localparam int unsigned SIDE_W = $bits(side_t);
  localparam int unsigned SIDE_CODE_W = SIDE_W + secded_check_w(SIDE_W);

  typedef logic [SIDE_CODE_W-1:0] side_code_t;

  // side RAM word, two coded copies as in the flit; counted marks a flit whose
  // arrival already reported an ecc event, and the two age bits give its link level
  typedef struct packed {
    logic               arrived_top;
    logic               arrived_high;
    side_code_t         side_a;
    side_code_t         side_b;
    logic               counted;
    logic [EPOCH_W-1:0] birth;
  } side_word_t;

  localparam int unsigned SIDE_WORD_W = $bits(side_word_t);

  function automatic logic [EPOCH_W-1:0] time_epoch(logic [TIME_W-1:0] time_value);
    return EPOCH_W'(time_value >> AGE_SHIFT);
  endfunction

  // Epochs since birth, held at AGE_TOP. Hop charges and the source lead of the fairness
  // rule can put the birth up to 92 epochs ahead of the clock in the 8x8 build, so the top
  // 2**AGE_BAND_W epochs of the range are kept as they are and read as level 0.
  function automatic logic [EPOCH_W-1:0] age_elapsed(logic [EPOCH_W-1:0] epoch_now,
                                                     logic [EPOCH_W-1:0] birth);
    logic [EPOCH_W-1:0] elapsed;
    elapsed = epoch_now - birth;
    if (elapsed[EPOCH_W-1:AGE_BAND_W] == '1) return elapsed;
    return (elapsed > AGE_TOP) ? AGE_TOP : elapsed;
  endfunction

  function automatic logic [AGE_W-1:0] elapsed_level(logic [EPOCH_W-1:0] elapsed);
    return (elapsed > AGE_TOP) ? '0 : AGE_W'(elapsed);
  endfunction

  // one epoch later, leaving the band through zero
  function automatic logic [EPOCH_W-1:0] elapsed_step(logic [EPOCH_W-1:0] elapsed);
    return (elapsed == AGE_TOP) ? elapsed : elapsed + 1'b1;
  endfunction

  function automatic logic [AGE_W-1:0] age_level(logic [EPOCH_W-1:0] epoch_now,
                                                 logic [EPOCH_W-1:0] birth);
    return elapsed_level(age_elapsed(epoch_now, birth));
  endfunction

  // Epochs since birth of a flit read back from a buffer, where the birth may have wrapped
  // while the flit waited. A flit that arrived at the top level stays there. One that
  // arrived at level 1024 or more and now reads below 1024 or in the band has wrapped once.
  function automatic logic [EPOCH_W-1:0] stored_elapsed(logic [EPOCH_W-1:0] epoch_now,
                                                        logic [EPOCH_W-1:0] birth,
                                                        logic arrived_top, logic arrived_high);
    logic [EPOCH_W-1:0] elapsed;
    elapsed = age_elapsed(epoch_now, birth);
    if (arrived_top || (arrived_high && (elapsed[EPOCH_W-1] || !elapsed[AGE_W-1]))) begin
      return AGE_TOP;
    end
    return elapsed;
  endfunction

  // flit from the ingress to the admission unit: payload already coded
  typedef struct packed {
    ctrl_t             ctrl;
    header_t           hdr;
    logic [TIME_W-1:0] birth;
    payload_code_t     payload;
  } inject_flit_t;

  // space and acknowledgement message, routed XY to node dest: acknowledgements, grants
  // and recalls go from an egress to an admission unit, requests and returns the other way
  typedef enum logic [2:0] {
    SPACE_ACK     = 3'd0,
    SPACE_GRANT   = 3'd1,
    SPACE_REQUEST = 3'd2,
    SPACE_RETURN  = 3'd3,
    SPACE_RECALL  = 3'd4
  } space_kind_e;

  typedef struct packed {
    logic [NODE_W-1:0]  dest;
    logic [NODE_W-1:0]  origin;
    space_kind_e        kind;
    logic [CLASS_W-1:0] cls;
    logic [PAGE_W-1:0]  pages;
    logic               wanted;
  } space_msg_t;

  // Flow named by a FLOW_RESET write (valid) or a FLOW_FENCE write (fence), for one cycle.
  // The fence command keeps valid low, so units that only reset flows never see it.
  typedef struct packed {
    logic               valid;
    logic [NODE_W-1:0]  src;
    logic [NODE_W-1:0]  dest;
    logic [CLASS_W-1:0] cls;
    logic               fence;
  } flow_reset_t;

  // configuration fanned out from the register block
  typedef struct packed {
    logic                                 xy_only;
    logic [MAX_NODES-1:0]                 port_enable;
    logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] class_weight;
    logic [RATE_W-1:0]                    c0_rate;
    logic [BURST_W-1:0]                   c0_burst;
    logic [STALL_W-1:0]                   stall_limit;
    logic [GAP_W-1:0]                     gap_limit;
    logic [FAIR_PERIOD_W-1:0]             fair_period;
    logic [FAIR_WINDOW_W-1:0]             fair_window;
    logic                                 fair_on;
    flow_reset_t                          flow_reset;
  } cfg_t;

  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 8'd4;
  localparam logic [RATE_W-1:0] C0_RATE_RESET = 8'd64;
  localparam logic [BURST_W-1:0] C0_BURST_RESET = 12'd64;
  localparam logic [STALL_W-1:0] STALL_LIMIT_RESET = 20'd4096;
  localparam logic [GAP_W-1:0] GAP_LIMIT_RESET = 8'd16;
  // largest lead in epochs, whatever FAIR.WINDOW holds
  localparam int unsigned FAIR_WINDOW_MAX = 64;
  localparam logic [FAIR_PERIOD_W-1:0] FAIR_PERIOD_RESET = 12'd40;
  localparam logic [FAIR_WINDOW_W-1:0] FAIR_WINDOW_RESET = 7'd32;

  // per-port counters
  typedef enum logic [COUNTER_IDX_W-1:0] {
    CNT_RX_PACKETS       = 5'd0,
    CNT_RX_FLITS         = 5'd1,
    CNT_RX_DROPS         = 5'd2,
    CNT_RX_ERROR_TAILS   = 5'd3,
    CNT_TX_PACKETS       = 5'd4,
    CNT_TX_FLITS         = 5'd5,
    CNT_TX_ERROR_PACKETS = 5'd6,
    CNT_TX_DISCARDS      = 5'd7,
    CNT_ECC_CORRECTED    = 5'd8,
    CNT_ECC_UNCORRECTED  = 5'd9,
    CNT_HDR_REPAIRS      = 5'd10,
    CNT_STALL_EVENTS     = 5'd11,
    CNT_ADMIT_WAITS      = 5'd12,
    CNT_SPACE_REQUESTS   = 5'd13,
    CNT_ORDERED_SENT     = 5'd14,
    CNT_OPEN_SENT        = 5'd15
  } counter_e;

  // increments for every counter of one tile in one cycle
  typedef logic [NUM_COUNTERS-1:0][INC_W-1:0] stat_inc_t;

  // error kinds, one sticky status and interrupt bit each
  localparam int unsigned NUM_ERR_KINDS = 17;
  localparam int unsigned ERR_KIND_W = 5;

  typedef enum logic [ERR_KIND_W-1:0] {
    ERR_ECC_SINGLE     = 5'd0,
    ERR_DEST_RANGE     = 5'd1,
    ERR_DEST_DISABLED  = 5'd2,
    ERR_CLASS_RANGE    = 5'd3,
    ERR_LEN_RANGE      = 5'd4,
    ERR_SHORT_FRAME    = 5'd5,
    ERR_LONG_FRAME     = 5'd6,
    ERR_KEEP_HOLE      = 5'd7,
    ERR_GAP            = 5'd8,
    ERR_ECC_DOUBLE     = 5'd9,
    ERR_HDR_COPY       = 5'd10,
    ERR_ERROR_DELIVERY = 5'd11,
    ERR_EGRESS_DROP    = 5'd12,
    ERR_STALL          = 5'd13,
    ERR_PORT_DISABLED  = 5'd14,
    ERR_PROTOCOL       = 5'd15,
    ERR_FLOW_FENCED    = 5'd16
  } err_kind_e;

  typedef struct packed {
    logic                valid;
    err_kind_e           kind;
    logic [DETAIL_W-1:0] detail;
  } err_evt_t;

  // register map, byte addresses on APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_ENABLE_LO = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] REG_PORT_ENABLE_HI = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] REG_CLASS_WEIGHT = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] REG_C0_RATE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] REG_C0_BURST = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] REG_STALL_LIMIT = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] REG_GAP_LIMIT = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_MASK = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG0 = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOG1 = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] REG_FLOW_RESET = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] REG_FLOW_FENCE = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] REG_FAIR = 16'h0040;
  localparam logic [APB_ADDR_W-1:0] REG_COUNTER_BASE = 16'h1000;
  localparam int unsigned COUNTER_NODE_STRIDE = 64;
  localparam logic [APB_ADDR_W-1:0] REG_DRAINED_BASE = 16'h2000;
  localparam int unsigned DRAINED_NODE_STRIDE = 8;

  // tile read indexes past the counters
  localparam logic [COUNTER_IDX_W-1:0] READ_DRAINED_LO = 5'd16;
  localparam logic [COUNTER_IDX_W-1:0] READ_DRAINED_HI = 5'd17;
  // reset guard of the source tile, read by the register block alone
  localparam logic [COUNTER_IDX_W-1:0] READ_GUARD_LO = 5'd18;
  localparam logic [COUNTER_IDX_W-1:0] READ_GUARD_HI = 5'd19;
  localparam logic [COUNTER_IDX_W-1:0] READ_SETTLING = 5'd20;

  localparam logic [15:0] ID_MAGIC = 16'h504B;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // CTRL register bits
  localparam int unsigned CTRL_XY_ONLY = 0;
  localparam int unsigned CTRL_CLEAR_COUNTERS = 1;

  // FLOW_RESET register fields
  localparam int unsigned FLOW_RESET_SRC = 0;
  localparam int unsigned FLOW_RESET_DEST = 8;
  localparam int unsigned FLOW_RESET_CLASS = 16;
  localparam logic [31:0] FLOW_RESET_MASK = 32'h0003_3F3F;

  // FAIR register fields
  localparam int unsigned FAIR_PERIOD = 0;
  localparam int unsigned FAIR_WINDOW = 16;

  // tuser layouts at the fabric ports
  localparam int unsigned S_TUSER_W = BYTE_LEN_W + TUSER_CLASS_W + TUSER_DEST_W;
  localparam int unsigned M_TUSER_W = 1 + TUSER_CLASS_W + TUSER_DEST_W;

  typedef struct packed {
    logic [BYTE_LEN_W-1:0]    length;
    logic [TUSER_CLASS_W-1:0] cls;
    logic [TUSER_DEST_W-1:0]  dest;
  } s_tuser_t;

  typedef struct packed {
    logic                     error;
    logic [TUSER_CLASS_W-1:0] cls;
    logic [TUSER_DEST_W-1:0]  src;
  } m_tuser_t;

  // route helpers
  function automatic logic [NUM_PORTS-1:0] route_productive(route_t route);
    logic [NUM_PORTS-1:0] ports;
    ports = '0;
    ports[PORT_EAST] = (route.dx == DIR_PLUS);
    ports[PORT_WEST] = (route.dx == DIR_MINUS);
    ports[PORT_NORTH] = (route.dy == DIR_PLUS);
    ports[PORT_SOUTH] = (route.dy == DIR_MINUS);
    ports[PORT_LOCAL] = (route.dx == DIR_NONE) && (route.dy == DIR_NONE);
    return ports;
  endfunction

  function automatic port_e route_xy_port(route_t route);
    if (route.dx == DIR_PLUS) return PORT_EAST;
    if (route.dx == DIR_MINUS) return PORT_WEST;
    if (route.dy == DIR_PLUS) return PORT_NORTH;
    if (route.dy == DIR_MINUS) return PORT_SOUTH;
    return PORT_LOCAL;
  endfunction

  function automatic dir_e dir_towards(logic [NODE_W-1:0] target, logic [NODE_W-1:0] here);
    if (target > here) return DIR_PLUS;
    if (target < here) return DIR_MINUS;
    return DIR_NONE;
  endfunction

  // mesh coordinates of a node; x_bits is log2 of the mesh width
  function automatic logic [NODE_W-1:0] node_x(logic [NODE_W-1:0] node, int unsigned x_bits);
    return node & ((NODE_W'(1) << x_bits) - 1'b1);
  endfunction

  function automatic logic [NODE_W-1:0] node_y(logic [NODE_W-1:0] node, int unsigned x_bits);
    return node >> x_bits;
  endfunction

  // route still to travel from node here to node dest
  function automatic route_t route_between(logic [NODE_W-1:0] dest, logic [NODE_W-1:0] here,
                                           int unsigned x_bits);
    route_t route;
    route.dx = dir_towards(node_x(dest, x_bits), node_x(here, x_bits));
    route.dy = dir_towards(node_y(dest, x_bits), node_y(here, x_bits));
    return route;
  endfunction

  function automatic logic [VC_W-1:0] adaptive_vc(logic [CLASS_W-1:0] cls);
    return {cls, 1'b0};
  endfunction

  function automatic logic [VC_W-1:0] escape_vc(logic [CLASS_W-1:0] cls);
    return {cls, 1'b1};
  endfunction

endpackage
