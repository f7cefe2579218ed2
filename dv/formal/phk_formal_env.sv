module phk_formal_env
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X       = 4,
    parameter  int unsigned MESH_Y       = 4,
    parameter  int unsigned NODE_ID      = 5,
    parameter  int unsigned CLASSES      = 1,
    parameter  int unsigned DEPTH        = 2,
    parameter  int unsigned SEQ_BITS     = 3,
    parameter  int unsigned DRAIN_CYCLES = 64,
    parameter  int unsigned STALL_BOUND  = 6,
    localparam int unsigned VCS          = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W   = $clog2(VCS),
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1),
    localparam int unsigned HELD_W       = $clog2(DEPTH + 2),
    localparam int unsigned DRAIN_W      = $clog2(DRAIN_CYCLES + 1),
    localparam int unsigned INSIDE_W     = $clog2(NUM_PORTS * VCS * DEPTH + 1),
    localparam int unsigned STALL_W      = $clog2(STALL_BOUND + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input cfg_t              cfg,
    input logic [TIME_W-1:0] now,

    // stimulus of the senders on the input links
    input logic   [NUM_PORTS-1:0]                 send_valid,
    input logic   [NUM_PORTS-1:0][VC_INDEX_W-1:0] send_vc,
    input logic   [NUM_PORTS-1:0]                 send_head,
    input logic   [NUM_PORTS-1:0]                 send_tail,
    input route_t [NUM_PORTS-1:0]                 send_route,
    input mode_e  [NUM_PORTS-1:0]                 send_mode,
    input logic   [NUM_PORTS-1:0]                 send_mark,
    input logic   [NUM_PORTS-1:0][    TIME_W-1:0] send_birth,

    // credit returns of the receivers on the output links
    input logic [NUM_PORTS-1:0]                 return_valid,
    input logic [NUM_PORTS-1:0][VC_INDEX_W-1:0] return_vc,

    input logic                  drain,
    input logic [    PORT_W-1:0] watch_port,
    input logic [VC_INDEX_W-1:0] watch_vc,

    // sender state
    output logic [NUM_PORTS-1:0][ VCS-1:0][COUNT_W-1:0] send_credits,
    output logic [NUM_PORTS-1:0][ VCS-1:0]              send_open,
    output logic [NUM_PORTS-1:0]                        credit_valid,
    output logic [NUM_PORTS-1:0][VC_W-1:0]              credit_vc,

    // receiver state and observed output flits
    output logic   [NUM_PORTS-1:0][       VCS-1:0][HELD_W-1:0] held,
    output logic   [NUM_PORTS-1:0]                             out_valid,
    output logic   [NUM_PORTS-1:0][      VC_W-1:0]             out_vc,
    output logic   [NUM_PORTS-1:0]                             out_head,
    output logic   [NUM_PORTS-1:0]                             out_tail,
    output logic   [NUM_PORTS-1:0][    PORT_W-1:0]             out_source_port,
    output logic   [NUM_PORTS-1:0][VC_INDEX_W-1:0]             out_source_vc,
    output logic   [NUM_PORTS-1:0][  SEQ_BITS-1:0]             out_seq,
    output logic   [NUM_PORTS-1:0][    NODE_W-1:0]             out_dest,
    output mode_e  [NUM_PORTS-1:0]                             out_mode,
    output route_t [NUM_PORTS-1:0]                             out_route,

    // packet in progress on every output vc
    output logic [NUM_PORTS-1:0][VCS-1:0]                 out_open,
    output logic [NUM_PORTS-1:0][VCS-1:0][    PORT_W-1:0] owner_port,
    output logic [NUM_PORTS-1:0][VCS-1:0][VC_INDEX_W-1:0] owner_vc,
    output logic [NUM_PORTS-1:0][VCS-1:0][  SEQ_BITS-1:0] owner_seq,

    // tagged flit and watched input vc
    output logic                 mark_sent,
    output logic                 mark_left,
    output logic [NUM_PORTS-1:0] mark_out,
    output logic [NUM_PORTS-1:0] watch_out,
    output logic [ SEQ_BITS-1:0] watch_expected,
    output logic [   SEQ_BITS:0] watch_outstanding,
    output logic                 draining,
    output logic                 drain_done,

    // flits inside the router and drain cycles without an output flit
    output logic [INSIDE_W-1:0] held_inside,
    output logic [ STALL_W-1:0] stall_cycles
);

  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [VC_INDEX_W-1:0] vc;
    logic [SEQ_BITS-1:0]   seq;
    logic                  mark;
  } stamp_t;

  localparam int unsigned STAMP_W = $bits(stamp_t);
  localparam int unsigned HERE_X = NODE_ID % MESH_X;
  localparam int unsigned HERE_Y = NODE_ID / MESH_X;

  if (HERE_X == 0 || HERE_X + 1 >= MESH_X || HERE_Y == 0 || HERE_Y + 1 >= MESH_Y) begin : gen_position_check
    $error("phk_formal_env: the router must have four neighbours");
  end

  phk_link_if in_link[NUM_PORTS] ();
  phk_link_if out_link[NUM_PORTS] ();
  phk_stat_if stat ();

  logic [NUM_PORTS-1:0][VCS-1:0][SEQ_BITS-1:0] send_seq;
  logic [NUM_PORTS-1:0][VCS-1:0]               sent;
  logic [NUM_PORTS-1:0][VCS-1:0]               returned;
  logic [NUM_PORTS-1:0][VCS-1:0]               received;
  logic [NUM_PORTS-1:0][VCS-1:0]               released;
  logic [  DRAIN_W-1:0]                        drain_count;
  logic [          1:0]                        watch_out_count;
  logic                                        watch_in;
  logic [ INSIDE_W-1:0]                        flits_entering;
  logic [ INSIDE_W-1:0]                        flits_leaving;

  phk_router #(
      .MESH_X (MESH_X),
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_router (
      .clk     (clk),
      .rst_n   (rst_n),
      .node_id (NODE_W'(NODE_ID)),
      .cfg     (cfg),
      .now     (now),
      .in_link (in_link),
      .out_link(out_link),
      .stat    (stat)
  );

  // destination one hop along the route
  function automatic logic [NODE_W-1:0] route_dest(route_t route);
    int unsigned x;
    int unsigned y;
    x = (route.dx == DIR_PLUS) ? HERE_X + 1 : (route.dx == DIR_MINUS) ? HERE_X - 1 : HERE_X;
    y = (route.dy == DIR_PLUS) ? HERE_Y + 1 : (route.dy == DIR_MINUS) ? HERE_Y - 1 : HERE_Y;
    return NODE_W'(y * MESH_X + x);
  endfunction

  // input link drive
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_send
    ctrl_t         ctrl;
    header_t       header;
    payload_t      payload;
    stamp_t        stamp;
    ctrl_code_t    ctrl_code;
    header_code_t  header_code;
    payload_code_t payload_code;

    always_comb begin
      ctrl = '0;
      ctrl.ftype = flit_type_e'({send_tail[port], send_head[port]});
      header = '0;
      if (send_head[port]) begin
        header.dest  = route_dest(send_route[port]);
        header.src   = NODE_W'(NODE_ID);
        header.cls   = CLASS_W'(send_vc[port] >> 1);
        header.len   = LEN_W'(1);
        header.mode  = send_mode[port];
        header.route = send_route[port];
      end
      stamp.port = PORT_W'(port);
      stamp.vc = send_vc[port];
      stamp.seq = send_seq[port][send_vc[port]];
      stamp.mark = send_mark[port];
      payload = '0;
      payload.bytes = BYTES_W'(KEEP_W);
      payload.data[STAMP_W-1:0] = stamp;
    end

    phk_secded_enc #(
        .DATA_BITS(CTRL_W)
    ) u_ctrl_enc (
        .data(ctrl),
        .code(ctrl_code)
    );

    phk_secded_enc #(
        .DATA_BITS(HEADER_W)
    ) u_header_enc (
        .data(header),
        .code(header_code)
    );

    phk_secded_enc #(
        .DATA_BITS(PAYLOAD_W)
    ) u_payload_enc (
        .data(payload),
        .code(payload_code)
    );

    assign in_link[port].valid = send_valid[port];
    assign in_link[port].vc = VC_W'(send_vc[port]);
    assign in_link[port].flit = '{
            ctrl_a: ctrl_code,
            ctrl_b: ctrl_code,
            hdr_a: header_code,
            hdr_b: header_code,
            birth: time_epoch(send_birth[port]),
            level: age_level(time_epoch(now), time_epoch(send_birth[port])),
            payload: payload_code
        };
    assign credit_valid[port] = in_link[port].credit_valid;
    assign credit_vc[port] = in_link[port].credit_vc;
  end

  // output link observation
  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_observe
    ctrl_t   ctrl;
    header_t header;
    stamp_t  stamp;

    assign ctrl = ctrl_t'(out_link[port].flit.ctrl_a[CTRL_W-1:0]);
    assign header = header_t'(out_link[port].flit.hdr_a[HEADER_W-1:0]);
    assign stamp = stamp_t'(out_link[port].flit.payload[STAMP_W-1:0]);

    assign out_valid[port] = out_link[port].valid;
    assign out_vc[port] = out_link[port].vc;
    assign out_head[port] = ctrl.ftype[0];
    assign out_tail[port] = ctrl.ftype[1];
    assign out_source_port[port] = stamp.port;
    assign out_source_vc[port] = stamp.vc;
    assign out_seq[port] = stamp.seq;
    assign out_dest[port] = header.dest;
    assign out_mode[port] = header.mode;
    assign out_route[port] = header.route;

    assign mark_out[port] = out_valid[port] && stamp.mark;
    assign watch_out[port] = out_valid[port] && (stamp.port == watch_port) &&
        (stamp.vc == watch_vc);

    assign out_link[port].credit_valid = return_valid[port];
    assign out_link[port].credit_vc = VC_W'(return_vc[port]);
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        sent[port][vc] = send_valid[port] && (send_vc[port] == VC_INDEX_W'(vc));
        returned[port][vc] = credit_valid[port] && (credit_vc[port] == VC_W'(vc));
        received[port][vc] = out_valid[port] && (out_vc[port] == VC_W'(vc));
        released[port][vc] = return_valid[port] && (return_vc[port] == VC_INDEX_W'(vc));
      end
    end
  end

  // senders
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_credits <= {(NUM_PORTS * VCS) {COUNT_W'(DEPTH)}};
      send_open <= '0;
      send_seq <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < VCS; vc++) begin
          send_credits[port][vc] <= send_credits[port][vc] + COUNT_W'(returned[port][vc]) -
              COUNT_W'(sent[port][vc]);
          if (sent[port][vc]) begin
            send_open[port][vc] <= !send_tail[port];
            send_seq[port][vc]  <= send_seq[port][vc] + 1'b1;
          end
        end
      end
    end
  end

  // receivers and the packet seen on every output vc
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      out_open <= '0;
      owner_port <= '0;
      owner_vc <= '0;
      owner_seq <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int vc = 0; vc < VCS; vc++) begin
          held[port][vc] <= held[port][vc] + HELD_W'(received[port][vc]) -
              HELD_W'(released[port][vc]);
          if (received[port][vc]) begin
            out_open[port][vc]  <= !out_tail[port];
            owner_seq[port][vc] <= out_seq[port];
            if (out_head[port]) begin
              owner_port[port][vc] <= out_source_port[port];
              owner_vc[port][vc]   <= out_source_vc[port];
            end
          end
        end
      end
    end
  end

  // tagged flit and watched input vc
  assign watch_in = send_valid[watch_port] && (send_vc[watch_port] == watch_vc);

  always_comb begin
    watch_out_count = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (watch_out[port] && watch_out_count != 2'd3) begin
        watch_out_count = watch_out_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_sent <= 1'b0;
      mark_left <= 1'b0;
      watch_expected <= '0;
      watch_outstanding <= '0;
    end else begin
      if ((send_valid & send_mark) != '0) begin
        mark_sent <= 1'b1;
      end
      if (mark_out != '0) begin
        mark_left <= 1'b1;
      end
      watch_expected <= watch_expected + SEQ_BITS'(watch_out_count);
      watch_outstanding <= watch_outstanding + (SEQ_BITS + 1)'(watch_in) -
          (SEQ_BITS + 1)'(watch_out_count);
    end
  end

  // drain phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      draining <= 1'b0;
      drain_count <= '0;
    end else begin
      if (drain) begin
        draining <= 1'b1;
      end
      if (draining && !drain_done) begin
        drain_count <= drain_count + 1'b1;
      end
    end
  end

  assign drain_done = drain_count == DRAIN_W'(DRAIN_CYCLES);

  // progress during the drain
  assign flits_entering = INSIDE_W'($countones(send_valid));
  assign flits_leaving = INSIDE_W'($countones(out_valid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_inside  <= '0;
      stall_cycles <= '0;
    end else begin
      held_inside <= held_inside + flits_entering - flits_leaving;
      if (draining && held_inside != '0 && out_valid == '0) begin
        if (stall_cycles != STALL_W'(STALL_BOUND)) begin
          stall_cycles <= stall_cycles + 1'b1;
        end
      end else begin
        stall_cycles <= '0;
      end
    end
  end

endmodule
