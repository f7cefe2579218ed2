module tb_top #(
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4
);
  import phk_pkg::*;
  import phk_tb_pkg::*;

  localparam int NODES = MESH_X * MESH_Y;

  logic clk;
  logic rst_n;

  logic [NODES-1:0] s_axis_tvalid;
  logic [NODES-1:0] s_axis_tready;
  logic [NODES-1:0][DATA_W-1:0] s_axis_tdata;
  logic [NODES-1:0][KEEP_W-1:0] s_axis_tkeep;
  logic [NODES-1:0] s_axis_tlast;
  logic [NODES-1:0][S_TUSER_W-1:0] s_axis_tuser;

  logic [NODES-1:0] m_axis_tvalid;
  logic [NODES-1:0] m_axis_tready;
  logic [NODES-1:0][DATA_W-1:0] m_axis_tdata;
  logic [NODES-1:0][KEEP_W-1:0] m_axis_tkeep;
  logic [NODES-1:0] m_axis_tlast;
  logic [NODES-1:0][M_TUSER_W-1:0] m_axis_tuser;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  phk_fabric #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tkeep(s_axis_tkeep),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  phk_tb_env env;

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  // The reset registers of the fabric and the tiles start at random values like every other
  // register, so a unit can run on its power-up state for the first edges. The checkers are
  // therefore turned on only once the power-up reset has reached every unit.
  bit checkers_on;

  initial $assertoff;

  always @(posedge clk) begin
    if (!checkers_on && !env.in_reset) begin
      checkers_on = 1'b1;
      $asserton;
    end
  end

  // sample and step on the rising edge
  always @(posedge clk) begin
    env.edge_begin(rst_n);
    for (int p = 0; p < NODES; p++) begin
      env.ingress_edge(p, s_axis_tvalid[p], s_axis_tready[p]);
      env.egress_edge(p, m_axis_tvalid[p], m_axis_tready[p], m_axis_tdata[p], m_axis_tkeep[p],
                      m_axis_tlast[p], m_axis_tuser[p]);
    end
    env.apb_edge(pready, prdata, pslverr, irq);
    env.edge_end();
  end

  // Pins are written on the falling edge with blocking assignments. Nonblocking writes from
  // the block above were scheduled ahead of its method calls and lagged by one cycle.
  always @(negedge clk) begin
    rst_n = env.rst_n_next;
    for (int p = 0; p < NODES; p++) begin
      s_axis_tvalid[p] = env.drivers[p].tvalid;
      s_axis_tdata[p] = env.drivers[p].tdata;
      s_axis_tkeep[p] = env.drivers[p].tkeep;
      s_axis_tlast[p] = env.drivers[p].tlast;
      s_axis_tuser[p] = env.drivers[p].tuser;
      m_axis_tready[p] = env.sinks[p].tready;
    end
    psel = env.apb.psel;
    penable = env.apb.penable;
    pwrite = env.apb.pwrite;
    paddr = env.apb.paddr;
    pwdata = env.apb.pwdata;
    pstrb = env.apb.pstrb;
  end

  // Progress every 20,000 cycles, flushed with the rest of the output so that the log of a
  // run stopped at its wall-clock limit shows how far it got.
  always @(posedge clk) begin
    if (env != null && env.now != 0 && env.now % 20000 == 0) begin
      $display("cycle %0d: %0d frames delivered", env.now, env.scoreboard.good_delivered);
      $fflush();
    end
  end

  `include "phk_tb_tests.svh"
  `include "phk_tb_tests_perf.svh"
  `include "phk_tb_tests_corner.svh"
  `include "phk_tb_tests_random.svh"
  `include "phk_tb_tests_mutant.svh"
  `include "phk_tb_tests_state.svh"
  `include "phk_tb_tests_overtake.svh"
  `include "phk_tb_tests_bound.svh"
  `include "phk_tb_tests_lost.svh"
  `include "phk_tb_tests_drain.svh"
  `include "phk_tb_tests_fair.svh"
  `include "phk_tb_tests_load.svh"
  `include "phk_tb_tests_recovery.svh"
  `include "phk_tb_tests_fair_change.svh"
  `include "phk_tb_tests_disable_count.svh"
  `include "phk_tb_tests_lone.svh"
  `include "phk_tb_tests_ordered.svh"
  `include "phk_tb_tests_row.svh"
  `include "phk_tb_tests_reset.svh"
  `include "phk_tb_tests_escape.svh"
  `include "phk_tb_tests_space.svh"
  `include "phk_tb_tests_review.svh"
  `include "phk_tb_tests_unfenced.svh"
  `include "phk_tb_tests_guard.svh"

  initial begin
    string name;
    int seed;

    env = new(MESH_X, MESH_Y);
    rst_n = 0;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = '0;
    s_axis_tuser = '0;
    m_axis_tready = '0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
    $display("test %s seed %0d mesh %0dx%0d", name, seed, MESH_X, MESH_Y);

    wait_reset_done();
    case (name)
      "smoke": test_smoke();
      "random": test_random();
      "hotspot": test_hotspot();
      "stream": test_stream();
      "reset": test_reset();
      "reset_edge_read": test_reset_edge_read();
      "apb": test_apb();
      "malformed": test_malformed();
      "malformed_random": test_malformed_random();
      "disable": test_disable();
      "dead_sink": test_dead_sink();
      "latency": test_latency();
      "saturation": test_saturation();
      "throughput": test_throughput();
      "fairness": test_fairness();
      "hotspot_far": test_hotspot_far();
      "malformed_load": test_malformed_load();
      "fault_path": test_fault_path();
      "truncated_wormhole": test_truncated_wormhole();
      "hotspot_class0": test_hotspot_class0();
      "double_bit_head": test_double_bit_head();
      "store_full_escape": test_store_full_escape();
      "disable_in_flight": test_disable_in_flight();
      "trickle_sink": test_trickle_sink();
      "two_ackers": test_two_ackers();
      "random_long": test_random_long();
      "ecc_egress": test_ecc_egress();
      "dead_flows": test_dead_flows();
      "reset_config": test_reset_config();
      "state_ecc": test_state_ecc();
      "state_scrub": test_state_scrub();
      "state_two_kinds": test_state_two_kinds();
      "state_lost": test_state_lost();
      "state_drain": test_state_drain();
      "drain_deep": test_drain_deep();
      "state_fenced_report": test_state_fenced_report();
      "state_writeback_lost": test_state_writeback_lost();
      "ordered_overtake": test_ordered_overtake();
      "bound_hotspot": test_bound_hotspot();
      "bound_weighted": test_bound_weighted();
      "fair_off": test_fair_off();
      "fair_saturate_alone": test_fair_saturate_alone();
      "fair_below_share": test_fair_below_share();
      "flow_reset_unfenced": test_flow_reset_unfenced();
      "reset_one_edge": test_reset_one_edge();
      "fair_change": test_fair_change();
      "disable_count": test_disable_count();
      "lone_source": test_lone_source();
      "stopped_sink_row": test_stopped_sink_row();
      "lone_source_classes": test_lone_source_classes();
      "stopped_sink_unlimited": test_stopped_sink_unlimited();
      "latency_ordered": test_latency_ordered();
      "escape_stall_open": test_escape_stall_open();
      "space_requests": test_space_requests();
      "space_drained": test_space_drained();
      "space_stopped_source": test_space_stopped_source();
      "space_hotspot": test_space_hotspot();
      "space_weights": test_space_weights();
      "recall_pool": test_recall_pool();
      "grant_beside_acks": test_grant_beside_acks();
      "stopped_sink_pool": test_stopped_sink_pool();
      "lone_source_long": test_lone_source_long();
      "lone_source_medium": test_lone_source_medium();
      "stream_short": test_stream_short();
      "reset_at_drained": test_reset_at_drained();
      "hot_spot_short": test_hot_spot_short();
      "hot_spot_long": test_hot_spot_long();
      "crossed_leases": test_crossed_leases();
      "reset_in_recall": test_reset_in_recall();
      "diagonal_flow": test_diagonal_flow();
      "stopped_sink_stream": test_stopped_sink_stream();
      "unfenced_stopped_sink": test_unfenced_stopped_sink();
      "unfenced_load": test_unfenced_load();
      "unfenced_stale": test_unfenced_stale();
      "flow_reset_guard": test_flow_reset_guard();
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
    $display("TEST PASSED");
    $finish;
  end
endmodule
