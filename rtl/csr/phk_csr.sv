module phk_csr
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X = 4,
    parameter  int unsigned MESH_Y = 4,
    localparam int unsigned NODES  = MESH_X * MESH_Y
) (
    input  logic                clk,
    input  logic                rst_n,
           phk_apb_if.completer apb,
           phk_csr_if.csr       tiles[NODES],
    output logic                irq
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned STRB_W = WORD_W / 8;
  localparam int unsigned TILE_COUNT_W = $clog2(NUM_ERR_KINDS + 1);
  localparam int unsigned REPORT_COUNT_W = $clog2(NODES * NUM_ERR_KINDS + 1);
  localparam logic [MAX_NODES-1:0] PORTS_PRESENT = (NODES >= MAX_NODES) ? '1 :
      (MAX_NODES'(1) << NODES) - 1'b1;
  localparam logic [WORD_W-1:0] ID_VALUE = {ID_MAGIC, 8'(MESH_Y), 8'(MESH_X)};
  localparam int unsigned FENCE_SETTLE = 8;
  localparam int unsigned FENCE_WAIT_W = $clog2(FENCE_SETTLE + 1);
  localparam int unsigned RESET_SETTLE = 4;
  localparam int unsigned RESET_WAIT_W = $clog2(RESET_SETTLE + 1);

  // decode
  logic                                              access;
  logic      [    APB_ADDR_W-1:0]                    word_address;
  logic                                              counter_space;
  logic                                              drained_space;
  logic                                              tile_space;
  logic      [        NODE_W-1:0]                    counter_node;
  logic      [        NODE_W-1:0]                    drained_node;
  logic      [        NODE_W-1:0]                    tile_node;
  logic      [ COUNTER_IDX_W-1:0]                    counter_index;
  logic      [ COUNTER_IDX_W-1:0]                    tile_index;
  logic                                              register_hit;
  logic                                              read_only;
  logic                                              access_error;
  logic                                              counter_read;
  logic                                              write_enable;
  logic      [        WORD_W-1:0]                    register_data;

  // registers
  logic                                              xy_only;
  logic      [     MAX_NODES-1:0]                    port_enable;
  logic      [   NUM_CLASSES-1:0][     WEIGHT_W-1:0] class_weight;
  logic      [        RATE_W-1:0]                    c0_rate;
  logic      [       BURST_W-1:0]                    c0_burst;
  logic      [       STALL_W-1:0]                    stall_limit;
  logic      [         GAP_W-1:0]                    gap_limit;
  logic      [ FAIR_PERIOD_W-1:0]                    fair_period;
  logic      [ FAIR_WINDOW_W-1:0]                    fair_window;
  // verilator lint_off UNUSEDSIGNAL
  // reserved bits of FAIR are dropped
  logic      [        WORD_W-1:0]                    merged_fair;
  // verilator lint_on UNUSEDSIGNAL
  logic      [ NUM_ERR_KINDS-1:0]                    irq_status;
  logic      [ NUM_ERR_KINDS-1:0]                    irq_mask;
  logic                                              log_valid;
  err_kind_e                                         log_kind;
  logic      [        NODE_W-1:0]                    log_node;
  logic      [      DETAIL_W-1:0]                    log_detail;
  logic      [        WORD_W-1:0]                    log_count;
  logic                                              clear_counters;

  // flow reset command
  logic                                              flow_reset_valid;
  logic      [        NODE_W-1:0]                    flow_reset_src;
  logic      [        NODE_W-1:0]                    flow_reset_dest;
  logic      [       CLASS_W-1:0]                    flow_reset_cls;
  logic                                              flow_fence_valid;
  logic      [        WORD_W-1:0]                    flow_reset_word;
  logic      [        WORD_W-1:0]                    flow_fence_word;
  logic      [        WORD_W-1:0]                    merged_flow;
  logic      [        WORD_W-1:0]                    merged_fence;
  logic                                              fence_write;
  logic      [  FENCE_WAIT_W-1:0]                    fence_wait;

  // reset guard
  logic      [        NODE_W-1:0]                    reset_src;
  logic      [        NODE_W-1:0]                    reset_dest;
  logic                                              reset_in_mesh;
  logic                                              reset_write;
  logic                                              guard_read;
  logic                                              reset_refused;
  logic                                              reset_issue;
  logic      [     MAX_NODES-1:0]                    settle_pending;
  logic      [  RESET_WAIT_W-1:0]                    reset_wait;
  logic      [        NODE_W-1:0]                    poll_node;
  logic                                              poll_start;

  // counter read
  logic                                              read_start;
  logic                                              read_wait;
  logic      [        NODE_W-1:0]                    read_node;
  logic      [ COUNTER_IDX_W-1:0]                    read_target;
  logic                                              read_poll;
  logic      [        NODE_W-1:0]                    read_source;
  logic      [         NODES-1:0]                    read_request;
  logic      [ COUNTER_IDX_W-1:0]                    read_index;
  logic                                              read_busy;
  logic                                              read_done;
  logic      [         NODES-1:0]                    tile_ack;
  logic      [         NODES-1:0][    COUNTER_W-1:0] tile_data;
  logic      [     COUNTER_W-1:0]                    ack_data;
  logic      [     COUNTER_W-1:0]                    read_data;

  // error reports
  logic      [         NODES-1:0][NUM_ERR_KINDS-1:0] seen_in;
  err_evt_t  [         NODES-1:0]                    first_in;
  logic      [         NODES-1:0][ TILE_COUNT_W-1:0] tile_count;
  logic      [ NUM_ERR_KINDS-1:0]                    early_seen;
  err_evt_t                                          early_event;
  logic      [        NODE_W-1:0]                    early_node;
  logic      [ NUM_ERR_KINDS-1:0]                    seen_any;
  err_evt_t                                          first_event;
  logic      [        NODE_W-1:0]                    first_node;
  logic      [REPORT_COUNT_W-1:0]                    report_count;
  logic      [ NUM_ERR_KINDS-1:0]                    report_seen;
  err_evt_t                                          report_event;
  logic      [        NODE_W-1:0]                    report_node;
  logic      [REPORT_COUNT_W-1:0]                    report_total;
  logic      [          WORD_W:0]                    count_sum;
  logic                                              irq_raised;

  function automatic logic [WORD_W-1:0] merge(
      logic [WORD_W-1:0] old_value, logic [WORD_W-1:0] new_value, logic [STRB_W-1:0] strobe);
    logic [WORD_W-1:0] result;
    for (int lane = 0; lane < STRB_W; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  assign access = apb.psel && apb.penable;
  assign merged_flow = merge(flow_reset_word, apb.pwdata, apb.pstrb) & FLOW_RESET_MASK;
  assign merged_fence = merge(flow_fence_word, apb.pwdata, apb.pstrb) & FLOW_RESET_MASK;
  assign merged_fair = merge(register_data, apb.pwdata, apb.pstrb);
  assign word_address = {apb.paddr[APB_ADDR_W-1:2], 2'b00};
  assign counter_space = (apb.paddr[APB_ADDR_W-1:12] == REG_COUNTER_BASE[APB_ADDR_W-1:12]) &&
      (32'(apb.paddr[11:6]) < NODES);
  assign counter_node = apb.paddr[11:6];
  assign counter_index = COUNTER_IDX_W'(apb.paddr[5:2]);

  // drain status, two words per node after the counters
  assign drained_space = (apb.paddr[APB_ADDR_W-1:9] == REG_DRAINED_BASE[APB_ADDR_W-1:9]) &&
      (32'(apb.paddr[8:3]) < NODES);
  assign drained_node = apb.paddr[8:3];
  assign tile_space = counter_space || drained_space;
  assign tile_node = drained_space ? drained_node : counter_node;
  assign tile_index = drained_space ? (apb.paddr[2] ? READ_DRAINED_HI : READ_DRAINED_LO) :
      counter_index;

  // register map
  always_comb begin
    register_hit  = 1'b1;
    read_only     = 1'b0;
    register_data = '0;
    case (word_address)
      REG_ID: begin
        register_data = ID_VALUE;
        read_only = 1'b1;
      end
      REG_CTRL: register_data[CTRL_XY_ONLY] = xy_only;
      REG_PORT_ENABLE_LO: register_data = port_enable[31:0];
      REG_PORT_ENABLE_HI: register_data = port_enable[63:32];
      REG_CLASS_WEIGHT: register_data = class_weight;
      REG_C0_RATE: register_data = WORD_W'(c0_rate);
      REG_C0_BURST: register_data = WORD_W'(c0_burst);
      REG_STALL_LIMIT: register_data = WORD_W'(stall_limit);
      REG_GAP_LIMIT: register_data = WORD_W'(gap_limit);
      REG_IRQ_STATUS: register_data = WORD_W'(irq_status);
      REG_IRQ_MASK: register_data = WORD_W'(irq_mask);
      REG_ERR_LOG0: begin
        register_data[31] = log_valid;
        register_data[28:24] = log_kind;
        register_data[21:16] = log_node;
        register_data[15:0] = log_detail;
      end
      REG_ERR_LOG1: begin
        register_data = log_count;
        read_only = 1'b1;
      end
      REG_FLOW_RESET: register_data = flow_reset_word;
      REG_FLOW_FENCE: register_data = flow_fence_word;
      REG_VERSION: begin
        register_data = VERSION_VALUE;
        read_only = 1'b1;
      end
      REG_FAIR: begin
        register_data[FAIR_PERIOD+:FAIR_PERIOD_W] = fair_period;
        register_data[FAIR_WINDOW+:FAIR_WINDOW_W] = fair_window;
      end
      default: register_hit = 1'b0;
    endcase
    if (tile_space) begin
      read_only = 1'b1;
    end
  end

  assign access_error = (apb.paddr[1:0] != 2'b00) || !(register_hit || tile_space) ||
      (apb.pwrite && read_only);
  assign counter_read = tile_space && !apb.pwrite && !access_error;

  // A FLOW_RESET write whose source may still hold a settling flag reads the guard word of the
  // source first, and is refused when the flag of its destination is set and not drained.
  assign reset_src = merged_flow[FLOW_RESET_SRC+:NODE_W];
  assign reset_dest = merged_flow[FLOW_RESET_DEST+:NODE_W];
  assign reset_in_mesh = (32'(reset_src) < NODES) && (32'(reset_dest) < NODES);
  assign reset_write = apb.pwrite && (word_address == REG_FLOW_RESET) && !access_error;
  assign guard_read = reset_write && reset_in_mesh && settle_pending[reset_src];
  assign reset_refused = guard_read && read_data[reset_dest[4:0]];
  assign read_wait = counter_read || guard_read;

  // reset gates the ready term directly, so an access in the first cycle after reset completes
  assign apb.pready = rst_n && access && (!read_wait || read_done);
  assign apb.pslverr = apb.pready && (access_error || reset_refused);
  assign write_enable = apb.pready && apb.pwrite && !apb.pslverr;
  assign reset_issue = write_enable && (word_address == REG_FLOW_RESET);
  assign apb.prdata = (apb.pwrite || access_error) ? '0 : tile_space ? read_data : register_data;

  // configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xy_only <= 1'b0;
      port_enable <= PORTS_PRESENT;
      class_weight <= {NUM_CLASSES{WEIGHT_RESET}};
      c0_rate <= C0_RATE_RESET;
      c0_burst <= C0_BURST_RESET;
      stall_limit <= STALL_LIMIT_RESET;
      gap_limit <= GAP_LIMIT_RESET;
      fair_period <= FAIR_PERIOD_RESET;
      fair_window <= FAIR_WINDOW_RESET;
      irq_mask <= '0;
      clear_counters <= 1'b0;
      flow_reset_word <= '0;
      flow_fence_word <= '0;
    end else begin
      clear_counters <= 1'b0;
      if (write_enable) begin
        case (word_address)
          REG_CTRL: begin
            if (apb.pstrb[0]) begin
              xy_only <= apb.pwdata[CTRL_XY_ONLY];
              clear_counters <= apb.pwdata[CTRL_CLEAR_COUNTERS];
            end
          end
          REG_PORT_ENABLE_LO: begin
            port_enable[31:0] <= merge(port_enable[31:0], apb.pwdata, apb.pstrb) &
                PORTS_PRESENT[31:0];
          end
          REG_PORT_ENABLE_HI: begin
            port_enable[63:32] <= merge(port_enable[63:32], apb.pwdata, apb.pstrb) &
                PORTS_PRESENT[63:32];
          end
          REG_CLASS_WEIGHT: class_weight <= merge(class_weight, apb.pwdata, apb.pstrb);
          REG_C0_RATE: c0_rate <= RATE_W'(merge(WORD_W'(c0_rate), apb.pwdata, apb.pstrb));
          REG_C0_BURST: c0_burst <= BURST_W'(merge(WORD_W'(c0_burst), apb.pwdata, apb.pstrb));
          REG_STALL_LIMIT: begin
            stall_limit <= STALL_W'(merge(WORD_W'(stall_limit), apb.pwdata, apb.pstrb));
          end
          REG_GAP_LIMIT: gap_limit <= GAP_W'(merge(WORD_W'(gap_limit), apb.pwdata, apb.pstrb));
          REG_IRQ_MASK: begin
            irq_mask <= NUM_ERR_KINDS'(merge(WORD_W'(irq_mask), apb.pwdata, apb.pstrb));
          end
          REG_FLOW_RESET: begin
            flow_reset_word <= merged_flow;
          end
          REG_FLOW_FENCE: begin
            flow_fence_word <= merged_fence;
          end
          REG_FAIR: begin
            fair_period <= merged_fair[FAIR_PERIOD+:FAIR_PERIOD_W];
            fair_window <= merged_fair[FAIR_WINDOW+:FAIR_WINDOW_W];
          end
          default: ;
        endcase
      end
    end
  end

  // every write issues the command, with the fields as they read after the write
  assign fence_write = write_enable && (word_address == REG_FLOW_FENCE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flow_reset_valid <= 1'b0;
      flow_fence_valid <= 1'b0;
      flow_reset_src   <= '0;
      flow_reset_dest  <= '0;
      flow_reset_cls   <= '0;
    end else begin
      flow_reset_valid <= reset_issue;
      flow_fence_valid <= fence_write;
      if (reset_issue) begin
        flow_reset_src  <= merged_flow[FLOW_RESET_SRC+:NODE_W];
        flow_reset_dest <= merged_flow[FLOW_RESET_DEST+:NODE_W];
        flow_reset_cls  <= merged_flow[FLOW_RESET_CLASS+:CLASS_W];
      end else if (fence_write) begin
        flow_reset_src  <= merged_fence[FLOW_RESET_SRC+:NODE_W];
        flow_reset_dest <= merged_fence[FLOW_RESET_DEST+:NODE_W];
        flow_reset_cls  <= merged_fence[FLOW_RESET_CLASS+:CLASS_W];
      end
    end
  end

  // A drain status read waits until a fence written before it has reached the source and
  // every head sent before the fence has been counted, so the status never misses a send.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_wait <= '0;
    end else if (fence_write) begin
      fence_wait <= FENCE_WAIT_W'(FENCE_SETTLE);
    end else if (fence_wait != '0) begin
      fence_wait <= fence_wait - 1'b1;
    end
  end

  // Guard reads and polls wait until the flag of the last reset has been set at its tile.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_wait <= '0;
    end else if (reset_issue) begin
      reset_wait <= RESET_WAIT_W'(RESET_SETTLE);
    end else if (reset_wait != '0) begin
      reset_wait <= reset_wait - 1'b1;
    end
  end

  // A source stays pending from a reset until a poll finds no settling flag there. Writes
  // naming a source that is not pending take no wait states.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_pending <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        if (reset_issue && reset_in_mesh && (reset_src == NODE_W'(node))) begin
          settle_pending[node] <= 1'b1;
        end else if (read_busy && read_poll && (|tile_ack) && (read_source == NODE_W'(node)) &&
                     !ack_data[0]) begin
          settle_pending[node] <= 1'b0;
        end
      end
    end
  end

  // poll cursor, one node per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poll_node <= '0;
    end else if (poll_start || !settle_pending[poll_node]) begin
      poll_node <= (32'(poll_node) == NODES - 1) ? '0 : poll_node + 1'b1;
    end
  end

  // tile fan-out and fan-in
  for (genvar node = 0; node < NODES; node++) begin : gen_tile
    assign tiles[node].cfg.xy_only = xy_only;
    assign tiles[node].cfg.port_enable = port_enable;
    assign tiles[node].cfg.class_weight = class_weight;
    assign tiles[node].cfg.c0_rate = c0_rate;
    assign tiles[node].cfg.c0_burst = c0_burst;
    assign tiles[node].cfg.stall_limit = stall_limit;
    assign tiles[node].cfg.gap_limit = gap_limit;
    assign tiles[node].cfg.fair_period = fair_period;
    assign tiles[node].cfg.fair_window = fair_window;
    assign tiles[node].cfg.fair_on = (fair_period != '0) && (fair_window != '0);
    assign tiles[node].cfg.flow_reset = '{
            valid: flow_reset_valid,
            src: flow_reset_src,
            dest: flow_reset_dest,
            cls: flow_reset_cls,
            fence: flow_fence_valid
        };
    assign tiles[node].counters_clear = clear_counters;
    assign tiles[node].rd_valid = read_request[node];
    assign tiles[node].rd_index = read_index;
    assign tile_ack[node] = tiles[node].rd_ack;
    assign tile_data[node] = tiles[node].rd_data;
    assign seen_in[node] = tiles[node].err_seen;
    assign first_in[node] = tiles[node].err_first;
  end

  // tile read, one request in flight, the register access ahead of a poll
  assign read_start = access && read_wait && !read_busy && !read_done &&
      !(drained_space && (fence_wait != '0)) && !(guard_read && (reset_wait != '0));
  assign poll_start = settle_pending[poll_node] && !read_busy && !read_done &&
      !(access && read_wait) && !reset_issue && (reset_wait == '0);

  always_comb begin
    if (poll_start) begin
      read_node   = poll_node;
      read_target = READ_SETTLING;
    end else if (guard_read) begin
      read_node   = reset_src;
      read_target = reset_dest[5] ? READ_GUARD_HI : READ_GUARD_LO;
    end else begin
      read_node   = tile_node;
      read_target = tile_index;
    end
  end

  always_comb begin
    ack_data = '0;
    for (int node = 0; node < NODES; node++) begin
      ack_data |= tile_data[node] & {COUNTER_W{tile_ack[node]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_request <= '0;
      read_index <= '0;
      read_busy <= 1'b0;
      read_poll <= 1'b0;
      read_source <= '0;
      read_done <= 1'b0;
      read_data <= '0;
    end else begin
      read_request <= '0;
      if (read_start || poll_start) begin
        for (int node = 0; node < NODES; node++) begin
          read_request[node] <= (read_node == NODE_W'(node));
        end
        read_index  <= read_target;
        read_busy   <= 1'b1;
        read_poll   <= poll_start;
        read_source <= read_node;
      end
      if (read_busy && (|tile_ack)) begin
        read_busy <= 1'b0;
        if (!read_poll) begin
          read_done <= 1'b1;
          read_data <= ack_data;
        end
      end
      if (apb.pready || !apb.psel) begin
        read_done <= 1'b0;
      end
    end
  end

  // the lowest node number wins when several tiles report in one cycle
  always_comb begin
    report_seen  = '0;
    report_event = '0;
    report_node  = '0;
    for (int node = NODES - 1; node >= 0; node--) begin
      report_seen |= seen_in[node];
      if (first_in[node].valid) begin
        report_event = first_in[node];
        report_node  = NODE_W'(node);
      end
    end
  end

  always_comb begin
    report_total = '0;
    for (int node = 0; node < NODES; node++) begin
      report_total += REPORT_COUNT_W'(tile_count[node]);
    end
  end

  // reports take two register stages, because the count adds one bit per node and kind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_count <= '0;
      early_seen <= '0;
      early_event <= '0;
      early_node <= '0;
      seen_any <= '0;
      first_event <= '0;
      first_node <= '0;
      report_count <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        tile_count[node] <= TILE_COUNT_W'($countones(seen_in[node]));
      end
      early_seen <= report_seen;
      early_event <= report_event;
      early_node <= report_node;
      seen_any <= early_seen;
      first_event <= early_event;
      first_node <= early_node;
      report_count <= report_total;
    end
  end

  // status, log and count
  assign count_sum = {1'b0, log_count} + (WORD_W + 1)'(report_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      log_valid  <= 1'b0;
      log_kind   <= ERR_ECC_SINGLE;
      log_node   <= '0;
      log_detail <= '0;
      log_count  <= '0;
    end else begin
      irq_status <= irq_status | seen_any;
      if (write_enable && (word_address == REG_IRQ_STATUS)) begin
        irq_status <= (irq_status & ~NUM_ERR_KINDS'(apb.pwdata & {{8{apb.pstrb[3]}},
                                                                  {8{apb.pstrb[2]}},
                                                                  {8{apb.pstrb[1]}},
                                                                  {8{apb.pstrb[0]}}})) |
            seen_any;
      end

      // a report that meets the clearing write is logged after the clear
      if (write_enable && (word_address == REG_ERR_LOG0)) begin
        log_valid  <= first_event.valid;
        log_kind   <= first_event.kind;
        log_node   <= first_node;
        log_detail <= first_event.detail;
        log_count  <= WORD_W'(report_count);
      end else begin
        if (first_event.valid && !log_valid) begin
          log_valid  <= 1'b1;
          log_kind   <= first_event.kind;
          log_node   <= first_node;
          log_detail <= first_event.detail;
        end
        log_count <= count_sum[WORD_W] ? '1 : count_sum[WORD_W-1:0];
      end
    end
  end

  // interrupt, held low in reset like the other outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_raised <= 1'b0;
    end else begin
      irq_raised <= |(irq_status & irq_mask);
    end
  end

  assign irq = rst_n && irq_raised;

endmodule
