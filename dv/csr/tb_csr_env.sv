module tb_csr_env
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X = 4,
    parameter  int unsigned MESH_Y = 4,
    localparam int unsigned NODES  = MESH_X * MESH_Y
) (
    input  logic  clk,
    input  string test_name,
    input  int    seed,
    output bit    done
);

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  // a counter or drain status read waits at most this long, and a fence holds drain reads
  localparam int unsigned MAX_WAITS = 16;
  localparam int unsigned FENCE_SETTLE = 8;
  // source fairness and version registers, reset values as specified
  localparam logic [APB_ADDR_W-1:0] VERSION_ADDR = 16'h003C;
  localparam logic [APB_ADDR_W-1:0] FAIR_ADDR = 16'h0040;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] FAIR_RESET_VALUE = 32'h0020_0028;
  localparam logic [31:0] FAIR_MASK = 32'h007F_0FFF;
  localparam logic [MAX_NODES-1:0] PORTS_PRESENT = (NODES >= MAX_NODES) ? '1 :
      (MAX_NODES'(1) << NODES) - 1'b1;

  logic rst_n;
  logic irq;

  phk_apb_if apb ();
  phk_csr_if tiles[NODES] ();

  phk_csr #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb),
      .tiles(tiles),
      .irq  (irq)
  );

  // reference register state
  bit                                                                    model_xy_only;
  logic            [    MAX_NODES-1:0]                                   model_port_enable;
  logic            [             31:0]                                   model_class_weight;
  logic            [             31:0]                                   model_c0_rate;
  logic            [             31:0]                                   model_c0_burst;
  logic            [             31:0]                                   model_stall_limit;
  logic            [             31:0]                                   model_gap_limit;
  logic            [             31:0]                                   model_fair;
  logic            [NUM_ERR_KINDS-1:0]                                   model_status;
  logic            [NUM_ERR_KINDS-1:0]                                   model_mask;
  bit                                                                    model_log_valid;
  logic            [             31:0]                                   model_log0;
  longint unsigned                                                       model_log_count;
  bit                                                                    model_clear_due;
  logic            [             31:0]                                   model_flow_reset;
  bit                                                                    model_flow_due;
  logic            [             31:0]                                   model_flow_fence;
  bit                                                                    model_fence_due;
  longint unsigned                                                       fence_seen_cycle;
  logic            [        NODES-1:0][        NODES-1:0]                settling;
  logic            [        NODES-1:0]                                   model_pending;
  longint unsigned                                                       reset_seen_cycle;

  // reports on their way to the status register, two stages
  logic            [NUM_ERR_KINDS-1:0]                                   pending_seen;
  int                                                                    pending_first_node;
  err_evt_t                                                              pending_first;
  int unsigned                                                           pending_count;
  logic            [NUM_ERR_KINDS-1:0]                                   later_seen;
  int                                                                    later_first_node;
  err_evt_t                                                              later_first;
  int unsigned                                                           later_count;
  bit                                                                    model_irq;

  // tile stimulus
  logic            [        NODES-1:0][NUM_ERR_KINDS-1:0]                drive_seen;
  err_evt_t        [        NODES-1:0]                                   drive_first;
  logic            [        NODES-1:0][ NUM_COUNTERS-1:0][COUNTER_W-1:0] tile_value;
  logic            [        NODES-1:0][            1:0][COUNTER_W-1:0]   tile_drained;
  logic            [        NODES-1:0]                                   tile_ack;
  logic            [        NODES-1:0][    COUNTER_W-1:0]                tile_data;
  logic            [        NODES-1:0]                                   tile_request;
  logic            [        NODES-1:0][COUNTER_IDX_W-1:0]                tile_index;
  logic            [        NODES-1:0]                                   tile_clear;
  cfg_t            [        NODES-1:0]                                   tile_cfg;

  // test state
  longint unsigned                                                       cycle;
  bit                                                                    previous_rst_n;
  bit                                                                    transfer_done;
  logic            [             31:0]                                   transfer_data;
  bit                                                                    transfer_error;
  int                                                                    request_node;
  int                                                                    request_index;
  int unsigned                                                           requests_seen;
  int unsigned                                                           reads_checked;
  int unsigned                                                           errors_checked;
  int unsigned                                                           first_cycle_accesses;
  int unsigned                                                           clears_seen;
  int unsigned                                                           flow_resets_seen;
  int unsigned                                                           flow_fences_seen;
  int unsigned                                                           drained_reads;
  int unsigned                                                           drained_after_fence;
  longint unsigned                                                       access_start;
  int unsigned                                                           most_waits;
  int unsigned                                                           report_percent;
  bit                                                                    guard_answered;
  int unsigned                                                           last_waits;
  bit                                                                    back_to_back;
  bit                                                                    guard_refuse;
  int                                                                    guard_dest;
  int unsigned                                                           guard_reads;
  int unsigned                                                           polls_seen;
  int unsigned                                                           refusals_seen;

  task automatic fail(string reason);
    $display("TEST FAILED: %0dx%0d: %s (cycle %0d)", MESH_X, MESH_Y, reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // tile connections
  for (genvar node = 0; node < NODES; node++) begin : gen_tile
    assign tiles[node].rd_ack = tile_ack[node];
    assign tiles[node].rd_data = tile_data[node];
    assign tiles[node].err_seen = drive_seen[node];
    assign tiles[node].err_first = drive_first[node];
    assign tile_request[node] = tiles[node].rd_valid;
    assign tile_index[node] = tiles[node].rd_index;
    assign tile_clear[node] = tiles[node].counters_clear;
    assign tile_cfg[node] = tiles[node].cfg;
  end

  function automatic bit tile_drained_bit(int node, int dest);
    return tile_drained[node][dest/32][dest%32];
  endfunction

  // behavioural tiles answer a counter read after a random delay
  int unsigned answer_delay[NODES];
  int unsigned answer_index[NODES];

  always @(negedge clk) begin
    for (int node = 0; node < NODES; node++) begin
      tile_ack[node]  = 1'b0;
      tile_data[node] = 'x;
      if (!rst_n) begin
        answer_delay[node] = 0;
      end else if (answer_delay[node] == 1) begin
        tile_ack[node] = 1'b1;
        if (answer_index[node] == READ_SETTLING) begin
          tile_data[node] = 32'(|settling[node]);
          if (settling[node] == '0) model_pending[node] = 1'b0;
          polls_seen++;
        end else if (answer_index[node] == READ_GUARD_LO || answer_index[node] == READ_GUARD_HI) begin
          tile_data[node] = '0;
          for (int dest = 0; dest < NODES; dest++) begin
            if (dest / 32 == answer_index[node] - READ_GUARD_LO) begin
              tile_data[node][dest%32] = settling[node][dest] && !tile_drained_bit(node, dest);
            end
          end
          guard_answered = 1'b1;
          guard_refuse = tile_data[node][guard_dest%32];
          guard_reads++;
        end else if (answer_index[node] >= NUM_COUNTERS) begin
          tile_data[node] = tile_drained[node][answer_index[node]-NUM_COUNTERS];
        end else begin
          tile_data[node] = tile_value[node][answer_index[node]];
        end
        answer_delay[node] = 0;
      end else if (answer_delay[node] > 1) begin
        answer_delay[node]--;
      end
    end
  end

  // reference register map
  function automatic bit mapped(logic [APB_ADDR_W-1:0] address, bit write, output bit counter);
    counter = 1'b0;
    if (address[1:0] != 0) return 1'b0;
    if (address >= REG_COUNTER_BASE && address < REG_COUNTER_BASE + COUNTER_NODE_STRIDE * NODES)
    begin
      counter = 1'b1;
      return !write;
    end
    if (address >= REG_DRAINED_BASE && address < REG_DRAINED_BASE + DRAINED_NODE_STRIDE * NODES)
    begin
      counter = 1'b1;
      return !write;
    end
    case (address)
      REG_ID, REG_ERR_LOG1, VERSION_ADDR: return !write;
      REG_CTRL, REG_PORT_ENABLE_LO, REG_PORT_ENABLE_HI, REG_CLASS_WEIGHT, REG_C0_RATE,
      REG_C0_BURST, REG_STALL_LIMIT, REG_GAP_LIMIT, REG_IRQ_STATUS, REG_IRQ_MASK, REG_ERR_LOG0,
      REG_FLOW_RESET, REG_FLOW_FENCE, FAIR_ADDR:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] model_read(logic [APB_ADDR_W-1:0] address);
    case (address)
      REG_ID: return {16'h504B, 8'(MESH_Y), 8'(MESH_X)};
      REG_CTRL: return {31'd0, model_xy_only};
      REG_PORT_ENABLE_LO: return model_port_enable[31:0];
      REG_PORT_ENABLE_HI: return model_port_enable[63:32];
      REG_CLASS_WEIGHT: return model_class_weight;
      REG_C0_RATE: return model_c0_rate;
      REG_C0_BURST: return model_c0_burst;
      REG_STALL_LIMIT: return model_stall_limit;
      REG_GAP_LIMIT: return model_gap_limit;
      REG_IRQ_STATUS: return 32'(model_status);
      REG_IRQ_MASK: return 32'(model_mask);
      REG_ERR_LOG0: return model_log0;
      REG_FLOW_RESET: return model_flow_reset;
      REG_FLOW_FENCE: return model_flow_fence;
      VERSION_ADDR: return VERSION_VALUE;
      FAIR_ADDR: return model_fair;
      REG_ERR_LOG1: return (model_log_count > 32'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(model_log_count);
      default: begin
        if (address >= REG_DRAINED_BASE) begin
          return tile_drained[(address-REG_DRAINED_BASE)/DRAINED_NODE_STRIDE][address[2]];
        end
        return tile_value[(address-REG_COUNTER_BASE)/COUNTER_NODE_STRIDE][address[5:2]];
      end
    endcase
  endfunction

  function automatic logic [31:0] lanes(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    logic [31:0] result = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strobe[lane]) result[8*lane+:8] = new_value[8*lane+:8];
    end
    return result;
  endfunction

  function automatic void model_reset();
    model_xy_only = 1'b0;
    model_port_enable = PORTS_PRESENT;
    model_class_weight = 32'h0404_0404;
    model_c0_rate = 64;
    model_c0_burst = 64;
    model_stall_limit = 4096;
    model_gap_limit = 16;
    model_fair = FAIR_RESET_VALUE;
    model_status = '0;
    model_mask = '0;
    model_log_valid = 1'b0;
    model_log0 = '0;
    model_log_count = 0;
    model_clear_due = 1'b0;
    model_flow_reset = '0;
    model_flow_due = 1'b0;
    model_flow_fence = '0;
    model_fence_due = 1'b0;
    fence_seen_cycle = 0;
    settling = '0;
    model_pending = '0;
    pending_seen = '0;
    pending_first = '0;
    pending_count = 0;
    later_seen = '0;
    later_first = '0;
    later_count = 0;
    model_irq = 1'b0;
  endfunction

  function automatic void model_write(logic [APB_ADDR_W-1:0] address, logic [31:0] data,
                                      logic [3:0] strobe);
    logic [31:0] lanes_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    case (address)
      REG_CTRL: begin
        if (strobe[0]) begin
          model_xy_only   = data[0];
          model_clear_due = data[1];
        end
      end
      REG_PORT_ENABLE_LO: begin
        model_port_enable[31:0] = lanes(model_port_enable[31:0], data, strobe) &
            PORTS_PRESENT[31:0];
      end
      REG_PORT_ENABLE_HI: begin
        model_port_enable[63:32] = lanes(model_port_enable[63:32], data, strobe) &
            PORTS_PRESENT[63:32];
      end
      REG_CLASS_WEIGHT: model_class_weight = lanes(model_class_weight, data, strobe);
      REG_C0_RATE: model_c0_rate = lanes(model_c0_rate, data, strobe) & 32'hFF;
      REG_C0_BURST: model_c0_burst = lanes(model_c0_burst, data, strobe) & 32'hFFF;
      REG_STALL_LIMIT: model_stall_limit = lanes(model_stall_limit, data, strobe) & 32'hF_FFFF;
      REG_GAP_LIMIT: model_gap_limit = lanes(model_gap_limit, data, strobe) & 32'hFF;
      FAIR_ADDR: model_fair = lanes(model_fair, data, strobe) & FAIR_MASK;
      REG_IRQ_MASK: model_mask = NUM_ERR_KINDS'(lanes(32'(model_mask), data, strobe));
      REG_FLOW_RESET: begin
        model_flow_reset = lanes(model_flow_reset, data, strobe) & 32'h0003_3F3F;
        model_flow_due = 1'b1;
      end
      REG_FLOW_FENCE: begin
        model_flow_fence = lanes(model_flow_fence, data, strobe) & 32'h0003_3F3F;
        model_fence_due = 1'b1;
      end
      default: ;
    endcase
  endfunction

  // one clock edge of the reference model, where the write completing now and the reports
  // presented two cycles earlier take effect together, and a report is logged after a clear
  function automatic void model_edge(bit write_now, logic [APB_ADDR_W-1:0] address,
                                     logic [31:0] data, logic [3:0] strobe);
    logic [NUM_ERR_KINDS-1:0] cleared = '0;
    if (write_now && address == REG_IRQ_STATUS) begin
      cleared = NUM_ERR_KINDS'(data & {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}},
                                       {8{strobe[0]}}});
    end
    model_status = (model_status & ~cleared) | pending_seen;
    if (write_now && address == REG_ERR_LOG0) begin
      model_log_valid = 1'b0;
      model_log0 = '0;
      model_log_count = 0;
    end
    if (pending_first.valid && !model_log_valid) begin
      model_log_valid = 1'b1;
      model_log0 = {
        1'b1, 2'b00, 5'(pending_first.kind), 2'b00, 6'(pending_first_node), pending_first.detail
      };
    end
    model_log_count += pending_count;
    if (write_now) model_write(address, data, strobe);
  endfunction

  // report pipeline, advanced once per cycle
  function automatic void take_reports();
    pending_seen = later_seen;
    pending_count = later_count;
    pending_first = later_first;
    pending_first_node = later_first_node;
    later_seen = '0;
    later_count = 0;
    later_first = '0;
    later_first_node = -1;
    for (int node = 0; node < NODES; node++) begin
      later_seen |= drive_seen[node];
      later_count += $countones(drive_seen[node]);
      if (drive_first[node].valid && later_first_node < 0) begin
        later_first_node = node;
        later_first = drive_first[node];
      end
    end
  endfunction

  // monitor and reference model
  always @(posedge clk) begin
    bit counter;
    bit legal;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    transfer_done = 1'b0;

    if (!rst_n) begin
      if (apb.pready || apb.pslverr || irq) fail("pready, pslverr or irq high in reset");
      model_reset();
    end else begin
      // outputs from the register state
      if (irq !== model_irq) fail("irq differs from status and mask of the cycle before");
      model_irq = |(model_status & model_mask);
      for (int node = 0; node < NODES; node++) begin
        if (tile_cfg[node].xy_only !== model_xy_only ||
            tile_cfg[node].port_enable !== model_port_enable ||
            tile_cfg[node].class_weight !== model_class_weight ||
            32'(tile_cfg[node].c0_rate) !== model_c0_rate ||
            32'(tile_cfg[node].c0_burst) !== model_c0_burst ||
            32'(tile_cfg[node].stall_limit) !== model_stall_limit ||
            32'(tile_cfg[node].gap_limit) !== model_gap_limit ||
            32'(tile_cfg[node].fair_period) !== 32'(model_fair[11:0]) ||
            32'(tile_cfg[node].fair_window) !== 32'(model_fair[22:16])) begin
          fail($sformatf("configuration at tile %0d differs", node));
        end
        if (tile_clear[node] !== model_clear_due) begin
          fail($sformatf("counters_clear at tile %0d is %b", node, tile_clear[node]));
        end
        if (tile_cfg[node].flow_reset.valid !== model_flow_due || (model_flow_due &&
            (32'(tile_cfg[node].flow_reset.src) !== 32'(model_flow_reset[5:0]) ||
             32'(tile_cfg[node].flow_reset.dest) !== 32'(model_flow_reset[13:8]) ||
             32'(tile_cfg[node].flow_reset.cls) !== 32'(model_flow_reset[17:16])))) begin
          fail($sformatf("flow reset at tile %0d is %b %0d/%0d/%0d, register %h", node,
                         tile_cfg[node].flow_reset.valid, tile_cfg[node].flow_reset.src,
                         tile_cfg[node].flow_reset.dest, tile_cfg[node].flow_reset.cls,
                         model_flow_reset));
        end
        if (tile_cfg[node].flow_reset.fence !== model_fence_due || (model_fence_due &&
            (32'(tile_cfg[node].flow_reset.src) !== 32'(model_flow_fence[5:0]) ||
             32'(tile_cfg[node].flow_reset.dest) !== 32'(model_flow_fence[13:8]) ||
             32'(tile_cfg[node].flow_reset.cls) !== 32'(model_flow_fence[17:16])))) begin
          fail($sformatf("flow fence at tile %0d is %b %0d/%0d/%0d, register %h", node,
                         tile_cfg[node].flow_reset.fence, tile_cfg[node].flow_reset.src,
                         tile_cfg[node].flow_reset.dest, tile_cfg[node].flow_reset.cls,
                         model_flow_fence));
        end
      end
      if (model_clear_due) clears_seen++;
      model_clear_due = 1'b0;
      for (int node = 0; node < NODES; node++) begin
        for (int dest = 0; dest < NODES; dest++) begin
          if (tile_drained_bit(node, dest)) settling[node][dest] = 1'b0;
        end
      end
      if (model_flow_due) begin
        flow_resets_seen++;
        if (32'(model_flow_reset[5:0]) < NODES && 32'(model_flow_reset[13:8]) < NODES) begin
          settling[model_flow_reset[5:0]][model_flow_reset[13:8]] = 1'b1;
          model_pending[model_flow_reset[5:0]] = 1'b1;
        end
      end
      model_flow_due = 1'b0;
      if (model_fence_due) begin
        flow_fences_seen++;
        fence_seen_cycle = cycle;
      end
      model_fence_due = 1'b0;

      // counter read requests
      for (int node = 0; node < NODES; node++) begin
        if (tile_request[node] === 1'b1) begin
          if (answer_delay[node] != 0) fail("second request to a tile");
          if (tile_index[node] == READ_SETTLING) begin
            if (!model_pending[node]) fail($sformatf("poll of tile %0d with no reset pending", node));
          end else if (tile_index[node] == READ_GUARD_LO || tile_index[node] == READ_GUARD_HI) begin
            if (!model_pending[node]) fail($sformatf("guard read of tile %0d, not pending", node));
          end
          if (tile_index[node] != READ_SETTLING &&
              (node != request_node || tile_index[node] != request_index)) begin
            fail($sformatf(
                 "request to tile %0d counter %0d, access is for %0d/%0d",
                 node,
                 tile_index[node],
                 request_node,
                 request_index
                 ));
          end
          // a drain status read reaches the tile only once a fence before it has settled there
          if (tile_index[node] == READ_DRAINED_LO || tile_index[node] == READ_DRAINED_HI) begin
            if (fence_seen_cycle != 0 && cycle - fence_seen_cycle < FENCE_SETTLE) begin
              fail($sformatf("drain status read %0d cycles after a fence command",
                             cycle - fence_seen_cycle));
            end
            if (fence_seen_cycle != 0 && cycle - fence_seen_cycle < 2 * FENCE_SETTLE) begin
              drained_after_fence++;
            end
            drained_reads++;
          end
          answer_delay[node] = $urandom_range(5, 1);
          answer_index[node] = tile_index[node];
          requests_seen++;
        end
      end

      if (!previous_rst_n && apb.psel && apb.penable) begin
        if (!apb.pready) fail("access refused in the first cycle after reset");
        first_cycle_accesses++;
      end

      // completing transfer
      if (apb.psel && apb.penable && apb.pready) begin
        logic [31:0] named;
        bit refuse;
        legal = mapped(apb.paddr, apb.pwrite, counter);
        refuse = 1'b0;
        last_waits = int'(cycle - access_start);

        // a reset is refused exactly when its guard read found the flag set and not drained
        if (apb.pwrite && apb.paddr == REG_FLOW_RESET) begin
          named = lanes(model_flow_reset, apb.pwdata, apb.pstrb);
          if (guard_answered) begin
            refuse = guard_refuse;
          end else if (32'(named[5:0]) < NODES && 32'(named[13:8]) < NODES &&
                       settling[named[5:0]][named[13:8]] &&
                       !tile_drained_bit(int'(named[5:0]), int'(named[13:8]))) begin
            fail($sformatf("reset of %0d -> %0d taken unread while the flag is set", named[5:0],
                           named[13:8]));
          end
          if (refuse) refusals_seen++;
        end

        if (cycle - access_start > MAX_WAITS) begin
          fail($sformatf("%0d wait states for %h", cycle - access_start, apb.paddr));
        end
        if (cycle - access_start > most_waits) most_waits = int'(cycle - access_start);
        transfer_done = 1'b1;
        transfer_data = apb.prdata;
        transfer_error = apb.pslverr;
        if (apb.pslverr !== (!legal || refuse)) begin
          fail($sformatf(
               "pslverr %b for %s of %h", apb.pslverr, apb.pwrite ? "write" : "read", apb.paddr));
        end
        if ((apb.pwrite || !legal) && apb.prdata !== '0) begin
          fail($sformatf("prdata %h on a write or an error", apb.prdata));
        end
        if (!apb.pwrite && legal) begin
          if (apb.prdata !== model_read(apb.paddr)) begin
            fail($sformatf(
                 "read of %h gave %h, expected %h", apb.paddr, apb.prdata, model_read(apb.paddr)));
          end
          reads_checked++;
          if (apb.paddr == REG_ERR_LOG0 || apb.paddr == REG_IRQ_STATUS) errors_checked++;
        end
        model_edge(apb.pwrite && legal && !refuse, apb.paddr, apb.pwdata, apb.pstrb);
      end else begin
        model_edge(1'b0, '0, '0, '0);
      end
      take_reports();
    end
    previous_rst_n = rst_n;
  end

  // requester
  task automatic apb_transfer(bit write, logic [APB_ADDR_W-1:0] address, logic [31:0] data,
                              logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = address;
    apb.pwdata = data;
    apb.pstrb = write ? strobe : 4'b0000;
    request_node = int'((address - REG_COUNTER_BASE) / COUNTER_NODE_STRIDE);
    request_index = int'(address[5:2]);
    if (address >= REG_DRAINED_BASE) begin
      request_node = int'((address - REG_DRAINED_BASE) / DRAINED_NODE_STRIDE);
      request_index = NUM_COUNTERS + int'(address[2]);
    end
    if (write && address == REG_FLOW_RESET) begin
      logic [31:0] named = lanes(model_flow_reset, data, strobe);
      request_node = int'(named[5:0]);
      guard_dest = int'(named[13:8]);
      request_index = named[13] ? int'(READ_GUARD_HI) : int'(READ_GUARD_LO);
    end
    guard_answered = 1'b0;
    @(negedge clk);
    apb.penable = 1'b1;
    access_start = cycle + 1;
    do @(negedge clk); while (!transfer_done && rst_n);
    read_data = transfer_data;
    error = transfer_error;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    if (!back_to_back) repeat ($urandom_range(2, 0)) @(negedge clk);
  endtask

  task automatic write_register(logic [APB_ADDR_W-1:0] address, logic [31:0] data,
                                logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    bit error;
    apb_transfer(1'b1, address, data, strobe, unused, error);
  endtask

  task automatic read_register(logic [APB_ADDR_W-1:0] address, output logic [31:0] data);
    bit error;
    apb_transfer(1'b0, address, '0, '0, data, error);
  endtask

  function automatic logic [APB_ADDR_W-1:0] random_address();
    case ($urandom_range(
        10, 0
    ))
      0, 1, 2, 3: return APB_ADDR_W'($urandom_range(16, 0) * 4);
      4, 5, 6: begin
        return APB_ADDR_W'(REG_COUNTER_BASE + COUNTER_NODE_STRIDE * $urandom_range(NODES - 1, 0) +
                           4 * $urandom_range(NUM_COUNTERS - 1, 0));
      end
      7: return APB_ADDR_W'($urandom_range(16'hFFFF, 0));
      8: return APB_ADDR_W'($urandom_range(16'h0FFF, 16'h0044) & 16'hFFFC);
      9: begin
        return APB_ADDR_W'(REG_DRAINED_BASE + DRAINED_NODE_STRIDE * $urandom_range(NODES, 0) +
                           4 * $urandom_range(1, 0));
      end
      default: begin
        case ($urandom_range(
            2, 0
        ))
          0: return REG_IRQ_STATUS;
          1: return REG_ERR_LOG0;
          default: return REG_CTRL;
        endcase
      end
    endcase
  endfunction

  // error reports, a few tiles at a time
  always @(negedge clk) begin
    drive_seen  = '0;
    drive_first = '0;
    if (rst_n && $urandom_range(99, 0) < report_percent) begin
      int unsigned reporters = $urandom_range(3, 1);
      repeat (reporters) begin
        int node = $urandom_range(NODES - 1, 0);
        err_kind_e kind = err_kind_e'($urandom_range(NUM_ERR_KINDS - 1, 0));
        drive_first[node].valid  = 1'b1;
        drive_first[node].kind   = kind;
        drive_first[node].detail = DETAIL_W'($urandom());
        drive_seen[node][kind]   = 1'b1;
        if ($urandom_range(3, 0) == 0) drive_seen[node][$urandom_range(NUM_ERR_KINDS-1, 0)] = 1'b1;
      end
    end
  end

  task automatic read_all_registers();
    logic [31:0] data;
    logic [APB_ADDR_W-1:0] addresses[17] = '{
        REG_ID,
        REG_CTRL,
        REG_PORT_ENABLE_LO,
        REG_PORT_ENABLE_HI,
        REG_CLASS_WEIGHT,
        REG_C0_RATE,
        REG_C0_BURST,
        REG_STALL_LIMIT,
        REG_GAP_LIMIT,
        REG_IRQ_STATUS,
        REG_IRQ_MASK,
        REG_ERR_LOG0,
        REG_ERR_LOG1,
        REG_FLOW_RESET,
        REG_FLOW_FENCE,
        VERSION_ADDR,
        FAIR_ADDR
    };
    foreach (addresses[index]) read_register(addresses[index], data);
  endtask

  // directed cases
  task automatic directed();
    logic [31:0] data;
    bit error;
    read_all_registers();

    // every counter of the first and last tile
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      read_register(APB_ADDR_W'(REG_COUNTER_BASE + 4 * index), data);
      read_register(APB_ADDR_W'(REG_COUNTER_BASE + COUNTER_NODE_STRIDE * (NODES - 1) + 4 * index),
                    data);
    end

    // slave errors
    apb_transfer(1'b1, REG_ID, 32'hFFFF_FFFF, 4'hF, data, error);
    if (!error) fail("write to ID accepted");
    apb_transfer(1'b1, REG_ERR_LOG1, 32'h1, 4'hF, data, error);
    if (!error) fail("write to ERR_LOG1 accepted");
    apb_transfer(1'b1, REG_COUNTER_BASE, 32'h1, 4'hF, data, error);
    if (!error) fail("write to a counter accepted");
    apb_transfer(1'b0, 16'h0044, '0, '0, data, error);
    if (!error) fail("read of 0x0044 accepted");
    apb_transfer(1'b0, 16'h0006, '0, '0, data, error);
    if (!error) fail("unaligned read accepted");
    apb_transfer(1'b1, 16'h2000, 32'h1, 4'hF, data, error);
    if (!error) fail("write to 0x2000 accepted");
    if (NODES < MAX_NODES) begin
      apb_transfer(1'b0, APB_ADDR_W'(REG_COUNTER_BASE + COUNTER_NODE_STRIDE * NODES), '0, '0, data,
                   error);
      if (!error) fail("counter of a missing tile accepted");
    end
    read_all_registers();

    // byte lanes
    write_register(REG_CLASS_WEIGHT, 32'h1122_3344, 4'b0101);
    write_register(REG_STALL_LIMIT, 32'hFFFF_FFFF, 4'b0100);
    write_register(REG_C0_BURST, 32'h0000_0ABC, 4'b0010);
    write_register(REG_PORT_ENABLE_LO, 32'h0000_0000, 4'b0001);
    write_register(REG_CTRL, 32'h0000_0003, 4'b0010);
    read_all_registers();
    write_register(REG_CTRL, 32'h0000_0003);
    write_register(REG_PORT_ENABLE_HI, 32'hFFFF_FFFF);
    read_all_registers();

    // fairness register by byte lane, bits above each field reading 0
    read_register(FAIR_ADDR, data);
    if (data !== FAIR_RESET_VALUE) fail($sformatf("FAIR reads %h after reset", data));
    write_register(FAIR_ADDR, 32'hFFFF_FFFF, 4'b0100);
    read_register(FAIR_ADDR, data);
    if (data !== 32'h007F_0028) fail($sformatf("FAIR reads %h after a window lane write", data));
    write_register(FAIR_ADDR, 32'h1234_5678, 4'b0011);
    read_register(FAIR_ADDR, data);
    if (data !== 32'h007F_0678) fail($sformatf("FAIR reads %h after a period lane write", data));
    write_register(FAIR_ADDR, 32'hA5C3_0000, 4'b1000);
    read_register(FAIR_ADDR, data);
    if (data !== 32'h007F_0678) fail($sformatf("FAIR reads %h after a reserved lane write", data));
    write_register(FAIR_ADDR, 32'hFFFF_FFFF);
    read_register(FAIR_ADDR, data);
    if (data !== FAIR_MASK) fail($sformatf("FAIR reads %h after writing all ones", data));
    write_register(FAIR_ADDR, 32'h0000_0000);
    read_register(FAIR_ADDR, data);
    if (data !== 32'h0000_0000) fail($sformatf("FAIR reads %h after writing 0", data));
    write_register(FAIR_ADDR, FAIR_RESET_VALUE);

    // version is read only
    read_register(VERSION_ADDR, data);
    if (data !== VERSION_VALUE) fail($sformatf("VERSION reads %h", data));
    apb_transfer(1'b1, VERSION_ADDR, 32'hFFFF_FFFF, 4'hF, data, error);
    if (!error) fail("write to VERSION accepted");
    apb_transfer(1'b1, VERSION_ADDR, 32'h0000_0000, 4'hF, data, error);
    read_register(VERSION_ADDR, data);
    if (data !== VERSION_VALUE) fail($sformatf("VERSION reads %h after writes", data));
    read_register(REG_ID, data);
    if (data !== {16'h504B, 8'(MESH_Y), 8'(MESH_X)}) fail($sformatf("ID reads %h", data));

    // flow reset commands, whole and by byte lane, the last one naming a missing node, with
    // every named pair drained so that the guard takes them all
    tile_drained[5][0][3] = 1'b1;
    tile_drained[5][0][10] = 1'b1;
    tile_drained[NODES-1][1][31] = 1'b1;
    write_register(REG_FLOW_RESET, 32'hFFFF_FFFF);
    write_register(REG_FLOW_RESET, 32'h0002_0305);
    write_register(REG_FLOW_RESET, 32'h0000_0A00, 4'b0010);
    write_register(REG_FLOW_RESET, 32'h0001_0000, 4'b0100);
    write_register(REG_FLOW_RESET, 32'(NODES), 4'b0001);
    read_all_registers();
    if (flow_resets_seen != 5) fail($sformatf("%0d flow resets seen of 5", flow_resets_seen));

    // drain status words of the first and last tile, and a read straight after a fence
    for (int half = 0; half < 2; half++) begin
      read_register(APB_ADDR_W'(REG_DRAINED_BASE + 4 * half), data);
      read_register(APB_ADDR_W'(REG_DRAINED_BASE + DRAINED_NODE_STRIDE * (NODES - 1) + 4 * half),
                    data);
    end
    apb_transfer(1'b1, REG_DRAINED_BASE, 32'h1, 4'hF, data, error);
    if (!error) fail("write to DRAINED accepted");
    apb_transfer(1'b0, APB_ADDR_W'(REG_DRAINED_BASE + 2), '0, '0, data, error);
    if (!error) fail("unaligned DRAINED read accepted");
    if (NODES < MAX_NODES) begin
      apb_transfer(1'b0, APB_ADDR_W'(REG_DRAINED_BASE + DRAINED_NODE_STRIDE * NODES), '0, '0,
                   data, error);
      if (!error) fail("DRAINED of a missing tile accepted");
    end
    write_register(REG_FLOW_FENCE, 32'h0001_0A05);
    read_register(APB_ADDR_W'(REG_DRAINED_BASE + DRAINED_NODE_STRIDE * (NODES - 1)), data);
    write_register(REG_FLOW_FENCE, 32'h0000_0300, 4'b0010);
    read_register(REG_FLOW_FENCE, data);
    if (data !== 32'h0001_0305) fail($sformatf("FLOW_FENCE reads %h after a lane write", data));
    read_register(REG_DRAINED_BASE + 4, data);
    if (flow_fences_seen != 2) fail($sformatf("%0d flow fences seen of 2", flow_fences_seen));
    if (drained_after_fence != 2) begin
      fail($sformatf("%0d drain status reads held behind a fence of 2", drained_after_fence));
    end

    // the kind above 15 reaches its own status bit and the log
    write_register(REG_IRQ_MASK, 32'h0001_0000);
    write_register(REG_ERR_LOG0, 32'h0);
    write_register(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    @(negedge clk);
    #1;
    drive_first[3] = '{valid: 1'b1, kind: ERR_FLOW_FENCED, detail: 16'h091C};
    drive_seen[3][ERR_FLOW_FENCED] = 1'b1;
    repeat (4) @(negedge clk);
    read_register(REG_ERR_LOG0, data);
    if (data !== {1'b1, 2'b00, 5'(ERR_FLOW_FENCED), 2'b00, 6'd3, 16'h091C}) begin
      fail($sformatf("ERR_LOG0 %h after a FLOW_FENCED report", data));
    end
    read_register(REG_IRQ_STATUS, data);
    if (data !== 32'h0001_0000) fail($sformatf("IRQ_STATUS %h after a FLOW_FENCED report", data));
    if (!irq) fail("irq low with the FLOW_FENCED status and mask set");
    write_register(REG_IRQ_STATUS, 32'h0001_0000);
    repeat (2) @(negedge clk);
    if (irq) fail("irq high after the FLOW_FENCED status was cleared");
    write_register(REG_IRQ_MASK, 32'h0000_0000);

    // simultaneous reports: the lowest node is logged
    write_register(REG_IRQ_MASK, 32'h0000_FFFF);
    @(negedge clk);
    report_percent = 0;
    repeat (2) @(negedge clk);
    write_register(REG_ERR_LOG0, 32'h0);
    write_register(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    fork
      begin
        @(negedge clk);
        #1;
        drive_first[NODES-1] = '{valid: 1'b1, kind: ERR_GAP, detail: 16'h00AA};
        drive_seen[NODES-1][ERR_GAP] = 1'b1;
        drive_first[2] = '{valid: 1'b1, kind: ERR_STALL, detail: 16'h0055};
        drive_seen[2][ERR_STALL] = 1'b1;
        drive_first[1] = '{valid: 1'b1, kind: ERR_KEEP_HOLE, detail: 16'h1234};
        drive_seen[1][ERR_KEEP_HOLE] = 1'b1;
      end
    join
    repeat (3) @(negedge clk);
    read_register(REG_ERR_LOG0, data);
    if (data !== {1'b1, 2'b00, 5'(ERR_KEEP_HOLE), 2'b00, 6'd1, 16'h1234}) begin
      fail($sformatf("ERR_LOG0 %h after simultaneous reports", data));
    end
    read_register(REG_ERR_LOG1, data);
    if (data !== 32'd3) fail($sformatf("ERR_LOG1 %0d after three reports", data));
    read_register(REG_IRQ_STATUS, data);
    if (!irq) fail("irq low with status and mask set");

    // two kinds from one tile in one cycle set both status bits and count twice
    write_register(REG_ERR_LOG0, 32'h0);
    write_register(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    fork
      begin
        @(negedge clk);
        #1;
        drive_first[NODES-2] = '{valid: 1'b1, kind: ERR_ECC_SINGLE, detail: 16'h0042};
        drive_seen[NODES-2][ERR_ECC_SINGLE] = 1'b1;
        drive_seen[NODES-2][ERR_HDR_COPY] = 1'b1;
      end
    join
    repeat (3) @(negedge clk);
    read_register(REG_ERR_LOG0, data);
    if (data !== {1'b1, 3'b000, 4'(ERR_ECC_SINGLE), 2'b00, 6'(NODES - 2), 16'h0042}) begin
      fail($sformatf("ERR_LOG0 %h after two kinds from one tile", data));
    end
    read_register(REG_ERR_LOG1, data);
    if (data !== 32'd2) fail($sformatf("ERR_LOG1 %0d after two kinds from one tile", data));
    read_register(REG_IRQ_STATUS, data);
    if (data !== 32'((1 << ERR_ECC_SINGLE) | (1 << ERR_HDR_COPY))) begin
      fail($sformatf("IRQ_STATUS %h after two kinds from one tile", data));
    end
    write_register(REG_IRQ_MASK, 32'h0000_0000);
    @(negedge clk);
    if (irq) fail("irq high with mask clear");
  endtask

  // reset guard

  function automatic logic [31:0] flow_word(int src, int dest, int cls);
    return {14'd0, 2'(cls), 2'd0, 6'(dest), 2'd0, 6'(src)};
  endfunction

  // drain status of one pair, changed between transfers only
  task automatic set_drained(int src, int dest, bit value);
    tile_drained[src][dest/32][dest%32] = value;
    @(negedge clk);
  endtask

  task automatic guard_write(int src, int dest, int cls, bit taken, string what,
                             bit no_waits = 1'b0);
    logic [31:0] previous;
    logic [31:0] data;
    int unsigned resets_before;
    bit error;
    read_register(REG_FLOW_RESET, previous);
    resets_before = flow_resets_seen;
    apb_transfer(1'b1, REG_FLOW_RESET, flow_word(src, dest, cls), 4'hF, data, error);
    if (error == taken) begin
      fail($sformatf("%s: reset of %0d -> %0d class %0d %s", what, src, dest, cls,
                     error ? "refused" : "taken"));
    end
    if (no_waits && last_waits != 0) begin
      fail($sformatf("%s: reset took %0d wait states", what, last_waits));
    end
    repeat (3) @(negedge clk);
    if (flow_resets_seen != resets_before + int'(taken)) begin
      fail($sformatf("%s: %0d flow reset commands reached the tiles", what,
                     flow_resets_seen - resets_before));
    end
    read_register(REG_FLOW_RESET, data);
    if (data !== (taken ? flow_word(src, dest, cls) : previous)) begin
      fail($sformatf("%s: FLOW_RESET reads %h", what, data));
    end
  endtask

  task automatic guard_directed();
    int src = NODES - 2;
    int dest = 2;
    int other = NODES - 1;
    int unsigned resets_before;
    int unsigned refusals_before;
    logic [31:0] data;
    bit error;

    // first reset with the flag clear
    set_drained(src, dest, 1'b0);
    set_drained(src, other, 1'b0);
    guard_write(src, dest, 0, 1'b1, "first reset", 1'b1);

    // refused while settling and not drained, other classes and the other destination
    guard_write(src, dest, 0, 1'b0, "second reset");
    guard_write(src, dest, 3, 1'b0, "reset of another class");
    guard_write(src, other, 1, 1'b1, "reset of another destination");
    guard_write(other, dest, 0, 1'b1, "reset of another source", 1'b1);

    // the flag clears once the pair reads drained
    set_drained(src, dest, 1'b1);
    guard_write(src, dest, 0, 1'b1, "reset after drained");
    guard_write(src, dest, 2, 1'b1, "reset while drained");

    // once every flag of the source has cleared, a poll drops it and resets take no waits
    set_drained(src, other, 1'b1);
    set_drained(other, dest, 1'b1);
    repeat (4 * NODES + 20) @(negedge clk);
    if (model_pending[src] || model_pending[other]) fail("sources still pending after drained");
    guard_write(src, dest, 1, 1'b1, "reset after the poll", 1'b1);

    // back to back, the second write must see the flag set by the first
    set_drained(src, dest, 1'b0);
    repeat (4 * NODES + 20) @(negedge clk);
    if (model_pending[src]) fail("source still pending before the back to back resets");
    resets_before = flow_resets_seen;
    refusals_before = refusals_seen;
    back_to_back = 1'b1;
    apb_transfer(1'b1, REG_FLOW_RESET, flow_word(src, dest, 0), 4'hF, data, error);
    apb_transfer(1'b1, REG_FLOW_RESET, flow_word(src, dest, 1), 4'hF, data, error);
    apb_transfer(1'b1, REG_FLOW_RESET, flow_word(src, dest, 0), 4'hF, data, error);
    back_to_back = 1'b0;
    repeat (3) @(negedge clk);
    if (flow_resets_seen != resets_before + 1 || refusals_seen != refusals_before + 2) begin
      fail("back to back resets: the first must be taken and the others refused");
    end
    set_drained(src, dest, 1'b1);
    resets_before = flow_resets_seen;
    back_to_back = 1'b1;
    apb_transfer(1'b1, REG_FLOW_RESET, flow_word(src, dest, 0), 4'hF, data, error);
    apb_transfer(1'b1, REG_FLOW_RESET, flow_word(src, dest, 1), 4'hF, data, error);
    apb_transfer(1'b1, REG_FLOW_RESET, flow_word(other, dest, 1), 4'hF, data, error);
    back_to_back = 1'b0;
    repeat (3) @(negedge clk);
    if (flow_resets_seen != resets_before + 3) fail("back to back resets of a drained pair refused");

    // a destination or source beyond the mesh is taken and sets nothing
    if (NODES < MAX_NODES) begin
      guard_write(src, NODES, 0, 1'b1, "reset of a missing destination");
      guard_write(NODES, dest, 0, 1'b1, "reset of a missing source", 1'b1);
    end

    // a lane write is guarded for the flow it names after the merge
    set_drained(src, dest, 1'b0);
    guard_write(src, dest, 0, 1'b1, "reset before the lane writes");
    apb_transfer(1'b1, REG_FLOW_RESET, 32'h0001_0000, 4'b0100, data, error);
    if (!error) fail("lane write naming a settling pair taken");
    apb_transfer(1'b1, REG_FLOW_RESET, 32'h0000_0100 * (dest + 1), 4'b0010, data, error);
    if (error) fail("lane write naming another destination refused");
    set_drained(src, dest, 1'b1);
  endtask

  // Resets of a few pairs among counter and drain reads, while their drain status changes.
  task automatic guard_random(int unsigned transfers);
    int pairs[4][2];
    logic [31:0] data;
    bit error;
    pairs = '{'{1, 2}, '{1, NODES - 1}, '{NODES - 1, 2}, '{0, NODES / 2}};
    for (int index = 0; index < 4; index++) set_drained(pairs[index][0], pairs[index][1], 1'b0);
    for (int unsigned index = 0; index < transfers; index++) begin
      int pair = $urandom_range(3, 0);
      int src = pairs[pair][0];
      int dest = pairs[pair][1];
      case ($urandom_range(9, 0))
        0, 1, 2, 3: begin
          back_to_back = ($urandom_range(3, 0) == 0);
          apb_transfer(1'b1, REG_FLOW_RESET, flow_word(src, dest, $urandom_range(3, 0)), 4'hF,
                       data, error);
          back_to_back = 1'b0;
        end
        4: set_drained(src, dest, !tile_drained_bit(src, dest));
        5: set_drained(src, dest, $urandom_range(3, 0) == 0);
        6: read_register(APB_ADDR_W'(REG_DRAINED_BASE + DRAINED_NODE_STRIDE * src + 4 * (dest / 32)),
                         data);
        7: read_register(APB_ADDR_W'(REG_COUNTER_BASE + COUNTER_NODE_STRIDE * src +
                                     4 * $urandom_range(NUM_COUNTERS - 1, 0)), data);
        8: apb_transfer(1'b1, REG_FLOW_FENCE, flow_word(src, dest, 0), 4'hF, data, error);
        default: repeat ($urandom_range(30, 1)) @(negedge clk);
      endcase
    end
  endtask

  task automatic random_traffic(int unsigned transfers);
    logic [31:0] data;
    bit error;
    for (int unsigned index = 0; index < transfers; index++) begin
      bit write = ($urandom_range(2, 0) == 0);
      logic [APB_ADDR_W-1:0] address = random_address();
      logic [31:0] value = $urandom();
      if ($urandom_range(9, 0) == 0) value = '1;
      if (address == REG_CTRL && $urandom_range(1, 0) == 0) value[1] = 1'b0;
      apb_transfer(write, address, value, 4'($urandom_range(15, 0)), data, error);
    end
  endtask

  initial begin
    done = 1'b0;
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    report_percent = 0;
    request_node = -1;
    previous_rst_n = 1'b0;
    for (int node = 0; node < NODES; node++) begin
      for (int index = 0; index < NUM_COUNTERS; index++) tile_value[node][index] = $urandom();
      for (int half = 0; half < 2; half++) tile_drained[node][half] = $urandom();
    end
    fence_seen_cycle = 0;
    most_waits = 0;
    back_to_back = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);

    case (test_name)
      "directed": begin
        // the setup phase sits in the last reset cycle, the access in the first after it
        apb.psel  = 1'b1;
        apb.paddr = REG_ID;
        @(negedge clk);
        rst_n = 1'b1;
        apb.penable = 1'b1;
        do @(negedge clk); while (!transfer_done);
        apb.psel = 1'b0;
        apb.penable = 1'b0;
        directed();
      end
      "guard": begin
        rst_n = 1'b1;
        guard_directed();
      end
      "guard_random": begin
        rst_n = 1'b1;
        report_percent = 10;
        guard_random(3000);
        if (refusals_seen == 0 || polls_seen == 0) fail("no refusal or poll");
        random_traffic(2000);
      end
      "random": begin
        rst_n = 1'b1;
        report_percent = 10;
        random_traffic(20000);
      end
      "reset": begin
        rst_n = 1'b1;
        report_percent = 10;
        for (int round = 0; round < 12; round++) begin
          fork
            random_traffic(1000);
            begin
              repeat ($urandom_range(600, 20)) @(negedge clk);
            end
          join_any
          disable fork;
          // reset in mid-transfer, then a register access straight after it
          rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
          apb.psel = 1'b1;
          apb.penable = 1'b0;
          apb.pwrite = 1'b0;
          apb.paddr = random_address();
          if (apb.paddr >= REG_COUNTER_BASE) apb.paddr = REG_C0_RATE;
          @(negedge clk);
          rst_n = 1'b1;
          apb.penable = 1'b1;
          do @(negedge clk); while (!transfer_done);
          apb.psel = 1'b0;
          apb.penable = 1'b0;
          read_all_registers();
        end
        if (first_cycle_accesses < 12) fail("accesses in the first cycle after reset missing");
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (reads_checked == 0) fail("no read checked");
    if (test_name inside {"guard", "guard_random"} && (guard_reads == 0 || refusals_seen == 0)) begin
      fail("reset guard not exercised");
    end
    if (!(test_name inside {"directed", "guard"}) && (requests_seen == 0 || errors_checked == 0)) begin
      fail("counter reads or error registers not exercised");
    end
    if (test_name == "random" && clears_seen == 0) fail("counter clear not exercised");
    if (test_name == "random" && flow_resets_seen == 0) fail("flow reset not exercised");
    if (test_name == "random" && (flow_fences_seen == 0 || drained_reads == 0)) begin
      fail("flow fence or drain status not exercised");
    end
    $display(
        "%0dx%0d: reads checked %0d, counter requests %0d, error register reads %0d, clears %0d, flow resets %0d",
        MESH_X, MESH_Y, reads_checked, requests_seen, errors_checked, clears_seen, flow_resets_seen);
    $display("%0dx%0d: flow fences %0d, drain status reads %0d (%0d held behind a fence), most wait states %0d",
             MESH_X, MESH_Y, flow_fences_seen, drained_reads, drained_after_fence, most_waits);
    $display("%0dx%0d: guard reads %0d, refused resets %0d, polls %0d", MESH_X, MESH_Y, guard_reads,
             refusals_seen, polls_seen);
    done = 1'b1;
  end

endmodule
