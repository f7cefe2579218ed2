module phk_formal_router
  import phk_pkg::*;
#(
    parameter  int unsigned                 MESH_X       = 4,
    parameter  int unsigned                 MESH_Y       = 4,
    parameter  int unsigned                 NODE_ID      = 5,
    parameter  int unsigned                 CLASSES      = 1,
    parameter  int unsigned                 DEPTH        = 2,
    parameter  int unsigned                 SEQ_BITS     = 3,
    parameter  int unsigned                 DRAIN_CYCLES = 64,
    parameter  int unsigned                 STALL_BOUND  = 6,
    parameter  logic        [NUM_PORTS-1:0] ACTIVE_PORTS = '1,
    localparam int unsigned                 VCS          = 2 * CLASSES,
    localparam int unsigned                 VC_INDEX_W   = $clog2(VCS),
    localparam int unsigned                 COUNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned                 HELD_W       = $clog2(DEPTH + 2),
    localparam int unsigned                 INSIDE_W     = $clog2(NUM_PORTS * VCS * DEPTH + 1),
    localparam int unsigned                 STALL_W      = $clog2(STALL_BOUND + 1)
) (
    input logic clk,

    input logic   [ NUM_PORTS-1:0]                 send_request,
    input logic   [ NUM_PORTS-1:0][VC_INDEX_W-1:0] send_vc,
    input logic   [ NUM_PORTS-1:0]                 send_head,
    input logic   [ NUM_PORTS-1:0]                 send_tail,
    input route_t [ NUM_PORTS-1:0]                 send_route,
    input mode_e  [ NUM_PORTS-1:0]                 send_mode,
    input logic   [ NUM_PORTS-1:0]                 send_mark,
    input logic   [ NUM_PORTS-1:0]                 send_old,
    input logic   [ NUM_PORTS-1:0]                 return_valid,
    input logic   [ NUM_PORTS-1:0][VC_INDEX_W-1:0] return_vc,
    input logic                                    now_late,
    input logic                                    drain,
    input logic                                    xy_only,
    input logic   [    PORT_W-1:0]                 watch_port,
    input logic   [VC_INDEX_W-1:0]                 watch_vc
);

  // Registers below start from their declared values. The proof begins in reset and the
  // choices that hold for a whole run are compared against their first value.
  logic                                                    rst_n = 1'b0;
  logic                                                    started = 1'b0;
  logic                                                    xy_only_q;
  logic   [    PORT_W-1:0]                                 watch_port_q;
  logic   [VC_INDEX_W-1:0]                                 watch_vc_q;

  cfg_t                                                    cfg;
  logic   [ NUM_PORTS-1:0]                                 send_valid;
  logic   [    TIME_W-1:0]                                 now;
  logic   [ NUM_PORTS-1:0][    TIME_W-1:0]                 send_birth;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][   COUNT_W-1:0] send_credits;
  logic   [ NUM_PORTS-1:0][       VCS-1:0]                 send_open;
  logic   [ NUM_PORTS-1:0]                                 credit_valid;
  logic   [ NUM_PORTS-1:0][      VC_W-1:0]                 credit_vc;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][    HELD_W-1:0] held;
  logic   [ NUM_PORTS-1:0]                                 out_valid;
  logic   [ NUM_PORTS-1:0][      VC_W-1:0]                 out_vc;
  logic   [ NUM_PORTS-1:0]                                 out_head;
  logic   [ NUM_PORTS-1:0]                                 out_tail;
  logic   [ NUM_PORTS-1:0][    PORT_W-1:0]                 out_source_port;
  logic   [ NUM_PORTS-1:0][VC_INDEX_W-1:0]                 out_source_vc;
  logic   [ NUM_PORTS-1:0][  SEQ_BITS-1:0]                 out_seq;
  logic   [ NUM_PORTS-1:0][    NODE_W-1:0]                 out_dest;
  mode_e  [ NUM_PORTS-1:0]                                 out_mode;
  route_t [ NUM_PORTS-1:0]                                 out_route;
  logic   [ NUM_PORTS-1:0][       VCS-1:0]                 out_open;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][    PORT_W-1:0] owner_port;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][VC_INDEX_W-1:0] owner_vc;
  logic   [ NUM_PORTS-1:0][       VCS-1:0][  SEQ_BITS-1:0] owner_seq;
  logic                                                    mark_sent;
  logic                                                    mark_left;
  logic   [ NUM_PORTS-1:0]                                 mark_out;
  logic   [ NUM_PORTS-1:0]                                 watch_out;
  logic   [  SEQ_BITS-1:0]                                 watch_expected;
  logic   [    SEQ_BITS:0]                                 watch_outstanding;
  logic                                                    draining;
  logic                                                    drain_done;
  logic   [  INSIDE_W-1:0]                                 held_inside;
  logic   [   STALL_W-1:0]                                 stall_cycles;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    started <= 1'b1;
    xy_only_q <= xy_only;
    watch_port_q <= watch_port;
    watch_vc_q <= watch_vc;
  end

  run_constants :
  assume property (@(posedge clk)
      !started || (xy_only == xy_only_q && watch_port == watch_port_q && watch_vc == watch_vc_q));

  watch_port_exists :
  assume property (@(posedge clk) watch_port < PORT_W'(NUM_PORTS));

  // Input ports outside ACTIVE_PORTS stay idle, which lets a proof split the inputs into
  // smaller groups.
  assign send_valid = send_request & ACTIVE_PORTS;

  // register defaults, forced dimension order left free
  always_comb begin
    cfg = '0;
    cfg.xy_only = xy_only;
    cfg.port_enable = '1;
    cfg.class_weight = {NUM_CLASSES{WEIGHT_RESET}};
    cfg.c0_rate = C0_RATE_RESET;
    cfg.c0_burst = C0_BURST_RESET;
    cfg.stall_limit = STALL_LIMIT_RESET;
    cfg.gap_limit = GAP_LIMIT_RESET;
  end

  // Time and births take one of two values far apart, so the age levels of the vcs can
  // differ and saturate while only one bit per stored flit is free.
  always_comb begin
    now = {1'b0, now_late, {(TIME_W - 2) {1'b0}}};
    for (int port = 0; port < NUM_PORTS; port++) begin
      send_birth[port] = {1'b0, send_old[port], {(TIME_W - 2) {1'b0}}};
    end
  end

  phk_formal_env #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .NODE_ID     (NODE_ID),
      .CLASSES     (CLASSES),
      .DEPTH       (DEPTH),
      .SEQ_BITS    (SEQ_BITS),
      .DRAIN_CYCLES(DRAIN_CYCLES),
      .STALL_BOUND (STALL_BOUND)
  ) u_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .now              (now),
      .send_valid       (send_valid),
      .send_vc          (send_vc),
      .send_head        (send_head),
      .send_tail        (send_tail),
      .send_route       (send_route),
      .send_mode        (send_mode),
      .send_mark        (send_mark),
      .send_birth       (send_birth),
      .return_valid     (return_valid),
      .return_vc        (return_vc),
      .drain            (drain),
      .watch_port       (watch_port),
      .watch_vc         (watch_vc),
      .send_credits     (send_credits),
      .send_open        (send_open),
      .credit_valid     (credit_valid),
      .credit_vc        (credit_vc),
      .held             (held),
      .out_valid        (out_valid),
      .out_vc           (out_vc),
      .out_head         (out_head),
      .out_tail         (out_tail),
      .out_source_port  (out_source_port),
      .out_source_vc    (out_source_vc),
      .out_seq          (out_seq),
      .out_dest         (out_dest),
      .out_mode         (out_mode),
      .out_route        (out_route),
      .out_open         (out_open),
      .owner_port       (owner_port),
      .owner_vc         (owner_vc),
      .owner_seq        (owner_seq),
      .mark_sent        (mark_sent),
      .mark_left        (mark_left),
      .mark_out         (mark_out),
      .watch_out        (watch_out),
      .watch_expected   (watch_expected),
      .watch_outstanding(watch_outstanding),
      .draining         (draining),
      .drain_done       (drain_done),
      .held_inside      (held_inside),
      .stall_cycles     (stall_cycles)
  );

  phk_formal_props #(
      .MESH_X  (MESH_X),
      .NODE_ID (NODE_ID),
      .CLASSES (CLASSES),
      .DEPTH   (DEPTH),
      .SEQ_BITS   (SEQ_BITS),
      .STALL_BOUND(STALL_BOUND)
  ) u_props (
      .clk              (clk),
      .rst_n            (rst_n),
      .xy_only          (xy_only),
      .send_valid       (send_valid),
      .send_vc          (send_vc),
      .send_head        (send_head),
      .send_tail        (send_tail),
      .send_route       (send_route),
      .send_mode        (send_mode),
      .send_mark        (send_mark),
      .return_valid     (return_valid),
      .return_vc        (return_vc),
      .watch_port       (watch_port),
      .watch_vc         (watch_vc),
      .send_credits     (send_credits),
      .send_open        (send_open),
      .credit_valid     (credit_valid),
      .credit_vc        (credit_vc),
      .held             (held),
      .out_valid        (out_valid),
      .out_vc           (out_vc),
      .out_head         (out_head),
      .out_tail         (out_tail),
      .out_source_port  (out_source_port),
      .out_source_vc    (out_source_vc),
      .out_seq          (out_seq),
      .out_dest         (out_dest),
      .out_mode         (out_mode),
      .out_route        (out_route),
      .out_open         (out_open),
      .owner_port       (owner_port),
      .owner_vc         (owner_vc),
      .owner_seq        (owner_seq),
      .mark_sent        (mark_sent),
      .mark_left        (mark_left),
      .mark_out         (mark_out),
      .watch_out        (watch_out),
      .watch_expected   (watch_expected),
      .watch_outstanding(watch_outstanding),
      .draining         (draining),
      .drain_done       (drain_done),
      .held_inside      (held_inside),
      .stall_cycles     (stall_cycles)
  );

  // With more than three unsent flits in a vc, the side fields of the fourth come from the
  // side RAM. These covers read the input units, because no link shows which path a flit took.
  if (DEPTH > 3) begin : gen_side_ram
    logic [NUM_PORTS-1:0]                 side_valid;
    logic [NUM_PORTS-1:0]                 side_forward;
    logic [NUM_PORTS-1:0][VC_INDEX_W-1:0] side_vc;
    logic                                 watch_side_read = 1'b0;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
      assign side_valid[port] = u_env.u_router.gen_input[port].u_input.side_valid_q;
      assign side_forward[port] = u_env.u_router.gen_input[port].u_input.side_forward_q;
      assign side_vc[port] = u_env.u_router.gen_input[port].u_input.side_vc_q;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        watch_side_read <= 1'b0;
      end else if (side_valid[watch_port] && side_vc[watch_port] == watch_vc) begin
        watch_side_read <= 1'b1;
      end
    end

    side_ram_read :
    cover property (@(posedge clk) disable iff (!rst_n) (side_valid & ~side_forward) != '0);

    side_ram_forward :
    cover property (@(posedge clk) disable iff (!rst_n) (side_valid & side_forward) != '0);

    side_flit_left :
    cover property (@(posedge clk) disable iff (!rst_n)
        watch_side_read && watch_out != '0 && watch_expected == SEQ_BITS'(3));
  end

endmodule
