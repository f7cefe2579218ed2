module phk_router
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X  = 4,
    parameter int unsigned CLASSES = NUM_CLASSES,
    parameter int unsigned DEPTH   = VC_DEPTH
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic            [NODE_W-1:0] node_id,
    input cfg_t                         cfg,
    input logic            [TIME_W-1:0] now,
          phk_link_if.rx                in_link [NUM_PORTS],
          phk_link_if.tx                out_link[NUM_PORTS],
          phk_stat_if.unit              stat
);

  localparam int unsigned VCS = 2 * CLASSES;
  localparam int unsigned VC_INDEX_W = $clog2(VCS);
  localparam int unsigned EVENT_SUM_W = $clog2(3 * NUM_PORTS + 1);
  localparam int unsigned BACKLOG_W = 6;

  function automatic err_evt_t report_event(err_evt_t current, logic found, err_kind_e kind,
                                            logic [PORT_W-1:0] port, logic [VC_INDEX_W-1:0] vc);
    if (!found) return current;
    return '{valid: 1'b1, kind: kind, detail: DETAIL_W'({port, VC_W'(vc)})};
  endfunction

  // Up to three ecc events per port can meet in one cycle, more than one increment
  // carries, so the excess waits in a backlog and is counted in the cycles after.
  function automatic logic [INC_W-1:0] increment(logic [BACKLOG_W:0] total);
    return (total > (BACKLOG_W + 1)'({INC_W{1'b1}})) ? '1 : INC_W'(total);
  endfunction

  function automatic logic [BACKLOG_W-1:0] backlog(logic [BACKLOG_W:0] total);
    logic [BACKLOG_W:0] left;
    left = total - (BACKLOG_W + 1)'(increment(total));
    return left[BACKLOG_W] ? '1 : left[BACKLOG_W-1:0];
  endfunction

  // input side
  logic      [NUM_PORTS-1:0][       VCS-1:0] front_head;
  logic      [NUM_PORTS-1:0][       VCS-1:0] front_tail;
  logic      [NUM_PORTS-1:0]                 read_valid;
  logic      [NUM_PORTS-1:0][    PORT_W-1:0] read_port;
  logic      [NUM_PORTS-1:0][VC_INDEX_W-1:0] read_out_vc;
  logic      [NUM_PORTS-1:0]                 read_head;
  logic      [NUM_PORTS-1:0]                 read_top;
  logic      [NUM_PORTS-1:0][VC_INDEX_W-1:0] read_vc;
  logic      [NUM_PORTS-1:0]                 arrival_corrected_q;
  logic      [NUM_PORTS-1:0]                 arrival_uncorrected_q;
  logic      [NUM_PORTS-1:0]                 arrival_repaired_q;
  logic      [NUM_PORTS-1:0][VC_INDEX_W-1:0] arrival_vc_q;
  logic      [NUM_PORTS-1:0]                 side_corrected;
  logic      [NUM_PORTS-1:0]                 side_uncorrected;
  logic      [NUM_PORTS-1:0]                 side_repaired;
  logic      [NUM_PORTS-1:0][VC_INDEX_W-1:0] side_vc;

  // allocation
  logic      [NUM_PORTS-1:0]                 first_valid;
  logic      [NUM_PORTS-1:0][VC_INDEX_W-1:0] first_vc;
  logic      [NUM_PORTS-1:0][    PORT_W-1:0] first_port;
  logic      [NUM_PORTS-1:0]                 first_escape;
  logic      [NUM_PORTS-1:0]                 second_valid;
  logic      [NUM_PORTS-1:0][VC_INDEX_W-1:0] second_vc;
  logic      [NUM_PORTS-1:0][    PORT_W-1:0] second_port;
  logic      [NUM_PORTS-1:0]                 second_escape;

  // copy errors of the buffer reads, indexed by output port
  logic      [NUM_PORTS-1:0]                 read_corrected;
  logic      [NUM_PORTS-1:0]                 read_uncorrected;
  logic      [NUM_PORTS-1:0]                 read_repaired;
  logic      [NUM_PORTS-1:0][    PORT_W-1:0] read_source;
  logic      [NUM_PORTS-1:0][VC_INDEX_W-1:0] read_source_vc;

  logic      [BACKLOG_W-1:0]                 corrected_backlog_q;
  logic      [BACKLOG_W-1:0]                 uncorrected_backlog_q;
  logic      [BACKLOG_W-1:0]                 repaired_backlog_q;
  logic      [BACKLOG_W-1:0]                 corrected_backlog_next;
  logic      [BACKLOG_W-1:0]                 uncorrected_backlog_next;
  logic      [BACKLOG_W-1:0]                 repaired_backlog_next;
  stat_inc_t                                 inc_next;
  err_evt_t                                  err_next;
  logic      [NUM_ERR_KINDS-1:0]             err_seen_next;
  logic                                      unused_cfg;

  // unit wiring
  phk_router_front_if #(.CLASSES(CLASSES)) front[NUM_PORTS] ();
  phk_router_grant_if #(.CLASSES(CLASSES)) grant[NUM_PORTS] ();
  phk_router_read_if #(.CLASSES(CLASSES)) read[NUM_PORTS] ();
  phk_router_ecc_if #(.CLASSES(CLASSES)) ecc[NUM_PORTS] ();
  phk_router_request_if #(.CLASSES(CLASSES)) requests ();
  phk_router_send_if #(.CLASSES(CLASSES)) send[NUM_PORTS] ();
  phk_router_slot_if #(.CLASSES(CLASSES)) slot[NUM_PORTS] ();
  phk_router_credit_if #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) credit[NUM_PORTS] ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_input
    phk_input_unit #(
        .CLASSES(CLASSES),
        .DEPTH  (DEPTH)
    ) u_input (
        .clk    (clk),
        .rst_n  (rst_n),
        .now    (now),
        .in_link(in_link[port]),
        .front  (front[port]),
        .grant  (grant[port]),
        .read   (read[port]),
        .ecc    (ecc[port])
    );

    assign front_head[port] = front[port].head;
    assign front_tail[port] = front[port].tail;

    assign first_valid[port] = grant[port].first_valid;
    assign first_vc[port] = grant[port].first_vc;
    assign first_port[port] = grant[port].first_port;
    assign first_escape[port] = grant[port].first_escape;
    assign second_valid[port] = grant[port].second_valid;
    assign second_vc[port] = grant[port].second_vc;
    assign second_port[port] = grant[port].second_port;
    assign second_escape[port] = grant[port].second_escape;

    assign read_valid[port] = read[port].valid;
    assign read_port[port] = read[port].port;
    assign read_out_vc[port] = read[port].out_vc;
    assign read_head[port] = read[port].head;
    assign read_top[port] = read[port].top;
    assign read_vc[port] = read[port].vc;

    assign side_corrected[port] = ecc[port].side_corrected;
    assign side_uncorrected[port] = ecc[port].side_uncorrected;
    assign side_repaired[port] = ecc[port].side_repaired;
    assign side_vc[port] = ecc[port].side_vc;

    // arrival errors registered off the link decode
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        arrival_corrected_q[port] <= 1'b0;
        arrival_uncorrected_q[port] <= 1'b0;
        arrival_repaired_q[port] <= 1'b0;
      end else begin
        arrival_corrected_q[port] <= ecc[port].arrival_corrected;
        arrival_uncorrected_q[port] <= ecc[port].arrival_uncorrected;
        arrival_repaired_q[port] <= ecc[port].arrival_repaired;
      end
    end

    always_ff @(posedge clk) begin
      arrival_vc_q[port] <= ecc[port].arrival_vc;
    end
  end

  phk_vc_alloc #(
      .CLASSES(CLASSES)
  ) u_vc_alloc (
      .xy_only (cfg.xy_only),
      .front   (front),
      .credit  (credit),
      .requests(requests)
  );

  phk_switch_alloc #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_switch_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .class_weight(cfg.class_weight),
      .c0_rate     (cfg.c0_rate),
      .c0_burst    (cfg.c0_burst),
      .requests    (requests),
      .front       (front),
      .credit      (credit),
      .grant       (grant)
  );

  phk_crossbar u_crossbar (
      .clk  (clk),
      .rst_n(rst_n),
      .read (read),
      .slot (slot)
  );

  for (genvar out = 0; out < NUM_PORTS; out++) begin : gen_output
    phk_output_unit #(
        .MESH_X (MESH_X),
        .PORT   (out),
        .CLASSES(CLASSES),
        .DEPTH  (DEPTH)
    ) u_output (
        .clk     (clk),
        .rst_n   (rst_n),
        .node_id (node_id),
        .now     (now),
        .fair_on (cfg.fair_on),
        .out_link(out_link[out]),
        .send    (send[out]),
        .slot    (slot[out]),
        .credit  (credit[out])
    );

    // sends and stage 2 slot of this output port
    always_comb begin
      send[out].first_valid   = 1'b0;
      send[out].first_vc      = '0;
      send[out].first_head    = 1'b0;
      send[out].first_tail    = 1'b0;
      send[out].first_source  = '0;
      send[out].second_valid  = 1'b0;
      send[out].second_vc     = '0;
      send[out].second_head   = 1'b0;
      send[out].second_tail   = 1'b0;
      send[out].second_source = '0;
      slot[out].valid         = 1'b0;
      slot[out].source        = '0;
      slot[out].vc            = '0;
      slot[out].in_vc         = '0;
      slot[out].head          = 1'b0;
      slot[out].top           = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (first_valid[port] && first_port[port] == PORT_W'(out)) begin
          send[out].first_valid = 1'b1;
          send[out].first_vc = (first_vc[port] & ~VC_INDEX_W'(1)) | VC_INDEX_W'(first_escape[port]);
          send[out].first_head = front_head[port][first_vc[port]];
          send[out].first_tail = front_tail[port][first_vc[port]];
          send[out].first_source = PORT_W'(port);
        end
        if (second_valid[port] && second_port[port] == PORT_W'(out)) begin
          send[out].second_valid = 1'b1;
          send[out].second_vc = (second_vc[port] & ~VC_INDEX_W'(1)) |
              VC_INDEX_W'(second_escape[port]);
          send[out].second_head = front_head[port][second_vc[port]];
          send[out].second_tail = front_tail[port][second_vc[port]];
          send[out].second_source = PORT_W'(port);
        end
        if (read_valid[port] && read_port[port] == PORT_W'(out)) begin
          slot[out].valid = 1'b1;
          slot[out].source = PORT_W'(port);
          slot[out].vc = read_out_vc[port];
          slot[out].in_vc = read_vc[port];
          slot[out].head = read_head[port];
          slot[out].top = read_top[port];
        end
      end
    end

    assign read_corrected[out] = slot[out].read_corrected;
    assign read_uncorrected[out] = slot[out].read_uncorrected;
    assign read_repaired[out] = slot[out].read_repaired;
    assign read_source[out] = slot[out].read_source;
    assign read_source_vc[out] = slot[out].read_vc;
  end

  // fields used by other units of the tile
  assign unused_cfg = ^{cfg.port_enable, cfg.stall_limit, cfg.gap_limit, cfg.flow_reset};

  // ecc statistics, the lowest kind reported when several are found, then the lowest port,
  // and within a port an arrival ahead of a side RAM word ahead of a buffer read
  always_comb begin
    logic [EVENT_SUM_W-1:0] corrected_sum;
    logic [EVENT_SUM_W-1:0] uncorrected_sum;
    logic [EVENT_SUM_W-1:0] repaired_sum;
    logic [BACKLOG_W:0] corrected_total;
    logic [BACKLOG_W:0] uncorrected_total;
    logic [BACKLOG_W:0] repaired_total;
    inc_next = '0;
    err_next = '0;
    corrected_sum = '0;
    uncorrected_sum = '0;
    repaired_sum = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      corrected_sum = corrected_sum + EVENT_SUM_W'(arrival_corrected_q[port]) +
          EVENT_SUM_W'(side_corrected[port]) + EVENT_SUM_W'(read_corrected[port]);
      uncorrected_sum = uncorrected_sum + EVENT_SUM_W'(arrival_uncorrected_q[port]) +
          EVENT_SUM_W'(side_uncorrected[port]) + EVENT_SUM_W'(read_uncorrected[port]);
      repaired_sum = repaired_sum + EVENT_SUM_W'(arrival_repaired_q[port]) +
          EVENT_SUM_W'(side_repaired[port]) + EVENT_SUM_W'(read_repaired[port]);
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      err_next = report_event(err_next, read_repaired[port], ERR_HDR_COPY, read_source[port],
                              read_source_vc[port]);
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      err_next =
          report_event(err_next, side_repaired[port], ERR_HDR_COPY, PORT_W'(port), side_vc[port]);
      err_next = report_event(err_next, arrival_repaired_q[port], ERR_HDR_COPY, PORT_W'(port),
                              arrival_vc_q[port]);
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      err_next = report_event(err_next, read_uncorrected[port], ERR_ECC_DOUBLE, read_source[port],
                              read_source_vc[port]);
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      err_next = report_event(err_next, side_uncorrected[port], ERR_ECC_DOUBLE, PORT_W'(port),
                              side_vc[port]);
      err_next = report_event(err_next, arrival_uncorrected_q[port], ERR_ECC_DOUBLE, PORT_W'(port),
                              arrival_vc_q[port]);
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      err_next = report_event(err_next, read_corrected[port], ERR_ECC_SINGLE, read_source[port],
                              read_source_vc[port]);
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      err_next = report_event(err_next, side_corrected[port], ERR_ECC_SINGLE, PORT_W'(port),
                              side_vc[port]);
      err_next = report_event(err_next, arrival_corrected_q[port], ERR_ECC_SINGLE, PORT_W'(port),
                              arrival_vc_q[port]);
    end

    err_seen_next = '0;
    err_seen_next[ERR_ECC_SINGLE] = |{read_corrected, side_corrected, arrival_corrected_q};
    err_seen_next[ERR_ECC_DOUBLE] = |{read_uncorrected, side_uncorrected, arrival_uncorrected_q};
    err_seen_next[ERR_HDR_COPY] = |{read_repaired, side_repaired, arrival_repaired_q};

    corrected_total = (BACKLOG_W + 1)'(corrected_backlog_q) + (BACKLOG_W + 1)'(corrected_sum);
    uncorrected_total = (BACKLOG_W + 1)'(uncorrected_backlog_q) + (BACKLOG_W + 1)'(uncorrected_sum);
    repaired_total = (BACKLOG_W + 1)'(repaired_backlog_q) + (BACKLOG_W + 1)'(repaired_sum);
    inc_next[CNT_ECC_CORRECTED] = increment(corrected_total);
    inc_next[CNT_ECC_UNCORRECTED] = increment(uncorrected_total);
    inc_next[CNT_HDR_REPAIRS] = increment(repaired_total);
    corrected_backlog_next = backlog(corrected_total);
    uncorrected_backlog_next = backlog(uncorrected_total);
    repaired_backlog_next = backlog(repaired_total);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.inc <= '0;
      stat.err <= '0;
      stat.err_seen <= '0;
      corrected_backlog_q <= '0;
      uncorrected_backlog_q <= '0;
      repaired_backlog_q <= '0;
    end else begin
      stat.inc <= inc_next;
      stat.err <= err_next;
      stat.err_seen <= err_seen_next;
      corrected_backlog_q <= corrected_backlog_next;
      uncorrected_backlog_q <= uncorrected_backlog_next;
      repaired_backlog_q <= repaired_backlog_next;
    end
  end

endmodule
