  // configuration held in each tile
  cfg_t tile_cfg[NODES];

`ifndef PHK_TILE_LIBRARY
  for (genvar node = 0; node < NODES; node++) begin : gen_tile_cfg
    assign tile_cfg[node] = dut.gen_node[node].u_node.cfg;
  end
`else
  // a compiled tile reports its register through the probe bound into it
  import "DPI-C" function int phk_tile_cfg_read(
    input int unsigned node,
    input int unsigned words,
    output bit [$bits(cfg_t)-1:0] value
  );

  function automatic void read_tile_cfg();
    bit [$bits(cfg_t)-1:0] value;
    for (int n = 0; n < NODES; n++) begin
      if (phk_tile_cfg_read(n, ($bits(cfg_t) + 31) / 32, value) == 0)
        tb_fail($sformatf("node %0d has not reported its configuration", n));
      tile_cfg[n] = value;
    end
  endfunction
`endif

  function automatic cfg_t reset_cfg();
    cfg_t value;
    value.xy_only = 1'b0;
    value.port_enable = (NODES >= MAX_NODES) ? '1 : (MAX_NODES'(1) << NODES) - 1'b1;
    value.class_weight = {NUM_CLASSES{WEIGHT_RESET}};
    value.c0_rate = C0_RATE_RESET;
    value.c0_burst = C0_BURST_RESET;
    value.stall_limit = STALL_LIMIT_RESET;
    value.gap_limit = GAP_LIMIT_RESET;
    value.fair_period = 12'd40;
    value.fair_window = 7'd32;
    value.fair_on = 1'b1;
    value.flow_reset = '0;
    return value;
  endfunction

  function automatic void check_tile_cfg(cfg_t expected, string when);
`ifdef PHK_TILE_LIBRARY
    read_tile_cfg();
`endif
    for (int n = 0; n < NODES; n++)
      if (tile_cfg[n] !== expected)
        tb_fail($sformatf("node %0d holds configuration %h %s, expected %h", n, tile_cfg[n], when,
                          expected));
  endfunction

  // The entry register in each tile must return to the register block's reset values while
  // the tile is in reset, which is from the RESET_STAGES-th edge after rst_n is first sampled
  // low. Nothing moves during reset, so a wrong reset value there is invisible at the pins
  // and is checked on the register itself.
  task automatic test_reset_config();
    cfg_t written;
    longint reset_start;
    int unsigned in_reset_cycles;

    // every field away from its reset value
    written = reset_cfg();
    written.xy_only = 1'b1;
    written.port_enable[0] = 1'b0;
    written.class_weight = {8'd3, 8'd5, 8'd6, 8'd7};
    written.c0_rate = 8'd33;
    written.c0_burst = 12'd200;
    written.stall_limit = 20'd1000;
    written.gap_limit = 8'd9;
    written.fair_period = '0;
    written.fair_window = '0;
    written.fair_on = 1'b0;
    apb_write(REG_CTRL, 32'(1) << CTRL_XY_ONLY);
    apb_write(REG_PORT_ENABLE_LO, 32'(written.port_enable));
    apb_write(REG_CLASS_WEIGHT, 32'(written.class_weight));
    apb_write(REG_C0_RATE, 32'(written.c0_rate));
    apb_write(REG_C0_BURST, 32'(written.c0_burst));
    apb_write(REG_STALL_LIMIT, 32'(written.stall_limit));
    apb_write(REG_GAP_LIMIT, 32'(written.gap_limit));
    apb_write(REG_FAIR, 32'(0));
    wait_cycles(16);
    @(negedge clk);
    check_tile_cfg(written, "after the writes");

    // through reset and a few cycles beyond
    env.request_reset(4);
    do @(negedge clk); while (!env.in_reset);
    reset_start = env.now;
    in_reset_cycles = 0;
    while (env.in_reset) begin
      if (env.now < reset_start + RESET_STAGES) begin
        check_tile_cfg(written, "before the reset reaches the tile");
      end else begin
        check_tile_cfg(reset_cfg(), "in reset");
        in_reset_cycles++;
      end
      @(negedge clk);
    end
    if (in_reset_cycles != 4) tb_fail($sformatf("%0d cycles checked in reset, expected 4", in_reset_cycles));
    repeat (8) begin
      @(negedge clk);
      check_tile_cfg(reset_cfg(), "after reset");
    end

    // traffic still runs on the reset values
    env.send(env.generators[0].make_directed(0, NODES - 1, 1, 3, 17));
    env.send(env.generators[NODES-1].make_directed(NODES - 1, 0, 2, 1, KEEP_W));
    drain(5000);
    if (env.scoreboard.good_delivered != 2) tb_fail("frames after reset not both delivered");
    check_counters();
  endtask
