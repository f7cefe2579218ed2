module tb_admit_fair_hold;
  import phk_pkg::*;

  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam int unsigned NODE_ID = 5;
  localparam int unsigned HOLD = 3000;
  localparam int unsigned PERIOD = 48;
  localparam int unsigned WINDOW = 64;
  localparam logic [VC_W-1:0] HELD_VC = adaptive_vc(CLASS_W'(1));

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  logic [TIME_W-1:0] now;
  logic [MAX_NODES-1:0] drained;

  always #5 clk = ~clk;

  phk_inject_if inject ();
  phk_link_if link ();
  phk_space_if space_in ();
  phk_space_if space_out ();
  phk_stat_if stat ();

  phk_admit #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .node_id  (NODE_W'(NODE_ID)),
      .now      (now),
      .cfg      (cfg),
      .inject   (inject),
      .to_router(link),
      .space_in (space_in),
      .space_out(space_out),
      .stat     (stat),
      .drained  (drained)
  );

  header_t      link_hdr;
  ctrl_t        link_ctrl;
  header_code_t unused_hdr_fixed;
  ctrl_code_t   unused_ctrl_fixed;
  logic         unused_hdr_single;
  logic         unused_hdr_double;
  logic         unused_ctrl_single;
  logic         unused_ctrl_double;

  phk_secded_dec #(
      .DATA_BITS(HEADER_W)
  ) u_hdr_dec (
      .code      (link.flit.hdr_a),
      .data      (link_hdr),
      .code_fixed(unused_hdr_fixed),
      .single_err(unused_hdr_single),
      .double_err(unused_hdr_double)
  );

  phk_secded_dec #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_dec (
      .code      (link.flit.ctrl_a),
      .data      (link_ctrl),
      .code_fixed(unused_ctrl_fixed),
      .single_err(unused_ctrl_single),
      .double_err(unused_ctrl_double)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + 1'b1;
  end

  // credits come back a cycle after each flit, except on the held vc until released
  int unsigned held_credits;
  logic        release_one;

  always @(negedge clk) begin
    link.credit_valid = 1'b0;
    if (rst_n && release_one && held_credits != 0) begin
      link.credit_valid = 1'b1;
      link.credit_vc = HELD_VC;
      held_credits--;
      release_one = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && link.valid && link.vc == HELD_VC) held_credits++;
  end

  // heads seen on the local link
  int unsigned head_dest [$];
  int unsigned head_birth[$];
  int unsigned head_cycle[$];

  always @(posedge clk) begin
    if (rst_n && link.valid && link_ctrl.ftype[0]) begin
      head_dest.push_back(int'(link_hdr.dest));
      head_birth.push_back(int'(link.flit.birth));
      head_cycle.push_back(int'(now));
    end
  end

  function automatic inject_flit_t frame_flit(int unsigned dest, int unsigned cls,
                                              int unsigned len, int unsigned index,
                                              logic [TIME_W-1:0] presented);
    inject_flit_t flit;
    flit = '0;
    flit.ctrl.ftype = flit_type_e'({index == len - 1, index == 0});
    if (index == 0) begin
      flit.hdr.dest = NODE_W'(dest);
      flit.hdr.src  = NODE_W'(NODE_ID);
      flit.hdr.cls  = CLASS_W'(cls);
      flit.hdr.len  = LEN_W'(len);
    end
    flit.birth = presented;
    return flit;
  endfunction

  // The birth is the cycle the first beat is presented, as the ingress gives it.
  task automatic send_frame(int unsigned dest, int unsigned cls, int unsigned len,
                            output logic [TIME_W-1:0] presented);
    presented = now;
    for (int unsigned index = 0; index < len; index++) begin
      inject.valid <= 1'b1;
      inject.flit  <= frame_flit(dest, cls, len, index, presented);
      @(posedge clk);
      while (!inject.ready) @(posedge clk);
    end
    inject.valid <= 1'b0;
  endtask

  // A 16-flit frame takes every credit of the class 1 adaptive vc, so the next class 1
  // head waits for a credit, and a class 2 frame is presented behind it.
  task automatic run_round(int unsigned period, output int unsigned late_epochs);
    logic [TIME_W-1:0] presented_a;
    logic [TIME_W-1:0] presented_c;
    logic [TIME_W-1:0] presented_d;
    int unsigned       want;

    rst_n = 1'b0;
    inject.valid = 1'b0;
    inject.flit = '0;
    space_in.valid = 1'b0;
    space_in.msg = '0;
    space_out.ready = 1'b1;
    held_credits = 0;
    release_one = 1'b0;
    head_dest.delete();
    head_birth.delete();
    head_cycle.delete();
    cfg = '0;
    cfg.port_enable = '1;
    for (int cls = 0; cls < NUM_CLASSES; cls++) cfg.class_weight[cls] = WEIGHT_RESET;
    cfg.c0_rate = C0_RATE_RESET;
    cfg.c0_burst = C0_BURST_RESET;
    cfg.stall_limit = STALL_LIMIT_RESET;
    cfg.gap_limit = GAP_LIMIT_RESET;
    cfg.fair_period = FAIR_PERIOD_W'(period);
    cfg.fair_window = FAIR_WINDOW_W'(WINDOW);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    send_frame(9, 1, 16, presented_a);
    send_frame(10, 1, 1, presented_c);
    fork
      send_frame(3, 2, 1, presented_d);
      begin
        repeat (HOLD) @(posedge clk);
        release_one = 1'b1;
      end
    join
    repeat (20) @(posedge clk);

    if (head_dest.size() != 3) begin
      $display("TEST FAILED: %0d heads sent, expected 3", head_dest.size());
      $fatal(1);
    end
    for (int i = 0; i < 3; i++) begin
      $display("  head to %0d sent at cycle %0d with birth epoch %0d", head_dest[i],
               head_cycle[i], head_birth[i]);
    end
    $display("  class 2 frame presented at cycle %0d (epoch %0d)", presented_d,
             time_epoch(presented_d));
    want = int'(time_epoch(presented_d));
    late_epochs = (head_birth[2] - want) % (1 << EPOCH_W);
  endtask

  initial begin
    int unsigned late_off;
    int unsigned late_on;

    $display("round 0: FAIR off");
    run_round(0, late_off);
    $display("  stamped %0d epochs after its presentation", late_off);
    $display("round 1: PERIOD %0d, WINDOW %0d", PERIOD, WINDOW);
    run_round(PERIOD, late_on);
    $display("  stamped %0d epochs after its presentation", late_on);

    if (late_off != 0) begin
      $display("TEST FAILED: with the rule off the head is stamped %0d epochs late", late_off);
      $fatal(1);
    end
    if (late_on > WINDOW) begin
      $display("TEST FAILED: a head of a source far below its share is stamped %0d epochs",
               late_on);
      $display("after its presentation, more than WINDOW (%0d)", WINDOW);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
