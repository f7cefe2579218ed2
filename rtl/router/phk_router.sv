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
  localparam int unsigned SUM_W = $clog2(VCS * DEPTH + 1);

  function automatic err_evt_t report_event(err_evt_t current, logic found, err_kind_e kind,
                                            logic [PORT_W-1:0] port, logic [VC_INDEX_W-1:0] vc);
    if (!found) return current;
    return '{valid: 1'b1, kind: kind, detail: DETAIL_W'({port, VC_W'(vc)})};
  endfunction

  function automatic logic [INC_W-1:0] saturate(logic [INC_W:0] sum);
    return sum[INC_W] ? '1 : sum[INC_W-1:0];
  endfunction

  // input side
  logic         [NUM_PORTS-1:0][       VCS-1:0]                front_valid;
  logic         [NUM_PORTS-1:0][       VCS-1:0]                front_head;
  logic         [NUM_PORTS-1:0][       VCS-1:0]                front_tail;
  route_t       [NUM_PORTS-1:0][       VCS-1:0]                front_route;
  logic         [NUM_PORTS-1:0][       VCS-1:0]                front_ordered;
  logic         [NUM_PORTS-1:0][       VCS-1:0][    AGE_W-1:0] front_level;
  logic         [NUM_PORTS-1:0][       VCS-1:0]                active;
  logic         [NUM_PORTS-1:0][       VCS-1:0][   PORT_W-1:0] alloc_port;
  logic         [NUM_PORTS-1:0][       VCS-1:0]                alloc_escape;
  logic         [NUM_PORTS-1:0]                                read_valid;
  logic         [NUM_PORTS-1:0][    PORT_W-1:0]                read_port;
  logic         [NUM_PORTS-1:0][VC_INDEX_W-1:0]                read_out_vc;
  logic         [NUM_PORTS-1:0]                                read_head;
  stored_flit_t [NUM_PORTS-1:0]                                read_flit;
  logic         [NUM_PORTS-1:0]                                ecc_corrected;
  logic         [NUM_PORTS-1:0]                                ecc_uncorrected;
  logic         [NUM_PORTS-1:0]                                hdr_repaired;
  logic         [NUM_PORTS-1:0][VC_INDEX_W-1:0]                arrival_vc;
  logic         [NUM_PORTS-1:0]                                side_corrected;
  logic         [NUM_PORTS-1:0]                                side_uncorrected;
  logic         [NUM_PORTS-1:0]                                side_repaired;
  logic         [NUM_PORTS-1:0][VC_INDEX_W-1:0]                side_vc;

  // allocation
  logic         [NUM_PORTS-1:0][       VCS-1:0][NUM_PORTS-1:0] request;
  logic         [NUM_PORTS-1:0][       VCS-1:0][NUM_PORTS-1:0] escape;
  logic         [NUM_PORTS-1:0][       VCS-1:0]                exclude_in;
  logic         [NUM_PORTS-1:0][       VCS-1:0]                exclude_out;
  logic         [NUM_PORTS-1:0]                                first_valid;
  logic         [NUM_PORTS-1:0][VC_INDEX_W-1:0]                first_vc;
  logic         [NUM_PORTS-1:0][    PORT_W-1:0]                first_port;
  logic         [NUM_PORTS-1:0]                                first_escape;
  logic         [NUM_PORTS-1:0]                                second_valid;
  logic         [NUM_PORTS-1:0][VC_INDEX_W-1:0]                second_vc;
  logic         [NUM_PORTS-1:0][    PORT_W-1:0]                second_port;
  logic         [NUM_PORTS-1:0]                                second_escape;

  // output side, indexed by output port
  logic         [NUM_PORTS-1:0][       VCS-1:0]                head_free;
  logic         [NUM_PORTS-1:0][       VCS-1:0]                has_credit;
  logic         [NUM_PORTS-1:0][     SUM_W-1:0]                credit_sum;
  logic         [NUM_PORTS-1:0]                                first_out_valid;
  logic         [NUM_PORTS-1:0][VC_INDEX_W-1:0]                first_out_vc;
  logic         [NUM_PORTS-1:0]                                first_out_head;
  logic         [NUM_PORTS-1:0]                                first_out_tail;
  logic         [NUM_PORTS-1:0][    PORT_W-1:0]                first_out_source;
  logic         [NUM_PORTS-1:0]                                second_out_valid;
  logic         [NUM_PORTS-1:0][VC_INDEX_W-1:0]                second_out_vc;
  logic         [NUM_PORTS-1:0]                                second_out_head;
  logic         [NUM_PORTS-1:0]                                second_out_tail;
  logic         [NUM_PORTS-1:0][    PORT_W-1:0]                second_out_source;
  logic         [NUM_PORTS-1:0]                                slot_valid;
  logic         [NUM_PORTS-1:0][    PORT_W-1:0]                slot_source;
  logic         [NUM_PORTS-1:0][VC_INDEX_W-1:0]                slot_vc;
  logic         [NUM_PORTS-1:0]                                slot_head;
  stored_flit_t [NUM_PORTS-1:0]                                out_flit;

  stat_inc_t                                                   inc_next;
  stat_inc_t                                                   inc_q;
  err_evt_t                                                    err_next;
  logic                                                        unused_cfg;
  err_evt_t                                                    err_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_input
    phk_input_unit #(
        .CLASSES(CLASSES),
        .DEPTH  (DEPTH)
    ) u_input (
        .clk             (clk),
        .rst_n           (rst_n),
        .now             (now),
        .in_link         (in_link[port]),
        .front_valid     (front_valid[port]),
        .front_head      (front_head[port]),
        .front_tail      (front_tail[port]),
        .front_route     (front_route[port]),
        .front_ordered   (front_ordered[port]),
        .front_level     (front_level[port]),
        .active          (active[port]),
        .alloc_port      (alloc_port[port]),
        .alloc_escape    (alloc_escape[port]),
        .first_valid     (first_valid[port]),
        .first_vc        (first_vc[port]),
        .first_port      (first_port[port]),
        .first_escape    (first_escape[port]),
        .second_valid    (second_valid[port]),
        .second_vc       (second_vc[port]),
        .second_port     (second_port[port]),
        .second_escape   (second_escape[port]),
        .read_valid      (read_valid[port]),
        .read_port       (read_port[port]),
        .read_out_vc     (read_out_vc[port]),
        .read_head       (read_head[port]),
        .read_flit       (read_flit[port]),
        .ecc_corrected   (ecc_corrected[port]),
        .ecc_uncorrected (ecc_uncorrected[port]),
        .hdr_repaired    (hdr_repaired[port]),
        .arrival_vc      (arrival_vc[port]),
        .side_corrected  (side_corrected[port]),
        .side_uncorrected(side_uncorrected[port]),
        .side_repaired   (side_repaired[port]),
        .side_vc         (side_vc[port])
    );
  end

  phk_vc_alloc #(
      .CLASSES(CLASSES)
  ) u_vc_alloc (
      .xy_only      (cfg.xy_only),
      .front_valid  (front_valid),
      .front_head   (front_head),
      .front_route  (front_route),
      .front_ordered(front_ordered),
      .active       (active),
      .alloc_port   (alloc_port),
      .alloc_escape (alloc_escape),
      .head_free    (head_free),
      .has_credit   (has_credit),
      .exclude_in   (exclude_in),
      .exclude_out  (exclude_out),
      .request      (request),
      .escape       (escape)
  );

  phk_switch_alloc #(
      .CLASSES(CLASSES),
      .DEPTH  (DEPTH)
  ) u_switch_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .class_weight (cfg.class_weight),
      .c0_rate      (cfg.c0_rate),
      .c0_burst     (cfg.c0_burst),
      .request      (request),
      .escape       (escape),
      .level        (front_level),
      .credit_sum   (credit_sum),
      .first_valid  (first_valid),
      .first_vc     (first_vc),
      .first_port   (first_port),
      .first_escape (first_escape),
      .second_valid (second_valid),
      .second_vc    (second_vc),
      .second_port  (second_port),
      .second_escape(second_escape),
      .exclude_in   (exclude_in),
      .exclude_out  (exclude_out)
  );

  // sends and stage 2 slot regrouped by output port
  always_comb begin
    first_out_valid   = '0;
    first_out_vc      = '0;
    first_out_head    = '0;
    first_out_tail    = '0;
    first_out_source  = '0;
    second_out_valid  = '0;
    second_out_vc     = '0;
    second_out_head   = '0;
    second_out_tail   = '0;
    second_out_source = '0;
    slot_valid        = '0;
    slot_source       = '0;
    slot_vc           = '0;
    slot_head         = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (first_valid[port]) begin
        first_out_valid[first_port[port]] = 1'b1;
        first_out_vc[first_port[port]] = (first_vc[port] & ~VC_INDEX_W'(1)) |
            VC_INDEX_W'(first_escape[port]);
        first_out_head[first_port[port]] = front_head[port][first_vc[port]];
        first_out_tail[first_port[port]] = front_tail[port][first_vc[port]];
        first_out_source[first_port[port]] = PORT_W'(port);
      end
      if (second_valid[port]) begin
        second_out_valid[second_port[port]] = 1'b1;
        second_out_vc[second_port[port]] = (second_vc[port] & ~VC_INDEX_W'(1)) |
            VC_INDEX_W'(second_escape[port]);
        second_out_head[second_port[port]] = front_head[port][second_vc[port]];
        second_out_tail[second_port[port]] = front_tail[port][second_vc[port]];
        second_out_source[second_port[port]] = PORT_W'(port);
      end
      if (read_valid[port]) begin
        slot_valid[read_port[port]] = 1'b1;
        slot_source[read_port[port]] = PORT_W'(port);
        slot_vc[read_port[port]] = read_out_vc[port];
        slot_head[read_port[port]] = read_head[port];
      end
    end
  end

  phk_crossbar u_crossbar (
      .clk          (clk),
      .rst_n        (rst_n),
      .select_valid (slot_valid),
      .select_source(slot_source),
      .read_flit    (read_flit),
      .out_flit     (out_flit)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_output
    phk_output_unit #(
        .MESH_X (MESH_X),
        .PORT   (port),
        .CLASSES(CLASSES),
        .DEPTH  (DEPTH)
    ) u_output (
        .clk          (clk),
        .rst_n        (rst_n),
        .node_id      (node_id),
        .now          (now),
        .out_link     (out_link[port]),
        .first_valid  (first_out_valid[port]),
        .first_vc     (first_out_vc[port]),
        .first_head   (first_out_head[port]),
        .first_tail   (first_out_tail[port]),
        .first_source (first_out_source[port]),
        .second_valid (second_out_valid[port]),
        .second_vc    (second_out_vc[port]),
        .second_head  (second_out_head[port]),
        .second_tail  (second_out_tail[port]),
        .second_source(second_out_source[port]),
        .slot_valid   (slot_valid[port]),
        .slot_vc      (slot_vc[port]),
        .slot_head    (slot_head[port]),
        .flit         (out_flit[port]),
        .head_free    (head_free[port]),
        .has_credit   (has_credit[port]),
        .credit_sum   (credit_sum[port])
    );
  end

  // fields used by other units of the tile
  assign unused_cfg = ^{cfg.port_enable, cfg.stall_limit, cfg.gap_limit};

  // ecc statistics, the lowest port reported when several see errors, and an
  // arriving flit ahead of a side RAM word of the same port
  always_comb begin
    logic [INC_W:0] corrected_sum;
    logic [INC_W:0] uncorrected_sum;
    logic [INC_W:0] repaired_sum;
    inc_next = '0;
    err_next = '0;
    corrected_sum = '0;
    uncorrected_sum = '0;
    repaired_sum = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      corrected_sum = corrected_sum + (INC_W + 1)'(ecc_corrected[port]) +
          (INC_W + 1)'(side_corrected[port]);
      uncorrected_sum = uncorrected_sum + (INC_W + 1)'(ecc_uncorrected[port]) +
          (INC_W + 1)'(side_uncorrected[port]);
      repaired_sum = repaired_sum + (INC_W + 1)'(hdr_repaired[port]) +
          (INC_W + 1)'(side_repaired[port]);
      err_next = report_event(err_next, side_corrected[port], ERR_ECC_SINGLE, PORT_W'(port),
                              side_vc[port]);
      err_next = report_event(err_next, ecc_corrected[port], ERR_ECC_SINGLE, PORT_W'(port),
                              arrival_vc[port]);
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      err_next =
          report_event(err_next, side_repaired[port], ERR_HDR_COPY, PORT_W'(port), side_vc[port]);
      err_next =
          report_event(err_next, hdr_repaired[port], ERR_HDR_COPY, PORT_W'(port), arrival_vc[port]);
    end
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      err_next = report_event(err_next, side_uncorrected[port], ERR_ECC_DOUBLE, PORT_W'(port),
                              side_vc[port]);
      err_next = report_event(err_next, ecc_uncorrected[port], ERR_ECC_DOUBLE, PORT_W'(port),
                              arrival_vc[port]);
    end
    // ten events in one cycle would overflow the increment, so it saturates
    inc_next[CNT_ECC_CORRECTED] = saturate(corrected_sum);
    inc_next[CNT_ECC_UNCORRECTED] = saturate(uncorrected_sum);
    inc_next[CNT_HDR_REPAIRS] = saturate(repaired_sum);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_q <= '0;
      err_q <= '0;
    end else begin
      inc_q <= inc_next;
      err_q <= err_next;
    end
  end

  assign stat.inc = inc_q;
  assign stat.err = err_q;

endmodule
