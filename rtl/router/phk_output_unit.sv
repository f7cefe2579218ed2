module phk_output_unit
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X     = 4,
    parameter  int unsigned PORT       = 0,
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS),
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1),
    localparam int unsigned SUM_W      = $clog2(VCS * DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [NODE_W-1:0] node_id,
    input logic [TIME_W-1:0] now,
    input logic fair_on,
    phk_link_if.tx out_link,
    phk_router_send_if.unit send,
    phk_router_slot_if.unit slot,
    phk_router_credit_if.unit credit
);

  localparam int unsigned X_W = $clog2(MESH_X);
  localparam int unsigned DISTANCE_W = $clog2(2 * MESH_X);
  localparam int unsigned BAND = 1 << AGE_BAND_W;
  localparam int unsigned CLASS_INDEX_W = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam int STEP_X = (PORT == int'(PORT_EAST)) ? 1 : (PORT == int'(PORT_WEST)) ? -1 : 0;
  localparam int STEP_Y = (PORT == int'(PORT_NORTH)) ? 1 : (PORT == int'(PORT_SOUTH)) ? -1 : 0;

  // coordinates of the router behind this port
  logic [NODE_W-1:0] here_x;
  logic [NODE_W-1:0] here_y;
  int                next_x;
  int                next_y;

  assign here_x = node_x(node_id, X_W);
  assign here_y = node_y(node_id, X_W);
  assign next_x = int'(here_x) + STEP_X;
  assign next_y = int'(here_y) + STEP_Y;

  function automatic dir_e direction(int target, int position);
    if (target > position) return DIR_PLUS;
    if (target < position) return DIR_MINUS;
    return DIR_NONE;
  endfunction

  logic         [       VCS-1:0][COUNT_W-1:0] credits;
  logic         [       VCS-1:0]              busy;
  logic         [       VCS-1:0][ PORT_W-1:0] owner;
  logic         [       VCS-1:0]              returned;
  logic         [       VCS-1:0]              sent_first;
  logic         [       VCS-1:0]              sent_second;
  logic         [     SUM_W-1:0]              sum_next;
  logic                                       slot_valid_q;
  logic         [VC_INDEX_W-1:0]              slot_vc_q;
  logic                                       slot_head_q;
  logic                                       slot_top_q;
  logic         [    PORT_W-1:0]              slot_source_q;
  logic         [VC_INDEX_W-1:0]              slot_in_vc_q;
  ctrl_t                                      ctrl;
  ctrl_t                                      ctrl_out;
  ctrl_code_t                                 ctrl_code;
  header_t                                    header;
  header_t                                    header_out;
  header_code_t                               header_code;
  logic                                       ctrl_corrected;
  logic                                       ctrl_repaired;
  logic                                       ctrl_failed;
  logic                                       header_corrected;
  logic                                       header_repaired;
  logic                                       header_failed;
  ctrl_code_t                                 unused_ctrl_fixed;
  header_code_t                               unused_header_fixed;
  logic                                       unused_ctrl_corrected;
  logic                                       unused_header_corrected;
  logic         [   EPOCH_W-1:0]              top_birth;
  flit_t                                      flit_out;
  logic                                       link_valid_q;
  logic         [VC_INDEX_W-1:0]              link_vc_q;
  flit_t                                      link_flit_q;
  logic         [   EPOCH_W-1:0]              link_epoch;
  logic         [   EPOCH_W-1:0]              charged_birth;
  logic         [   EPOCH_W-1:0]              escape_bound;
  logic                                       escape_clamp;

  // output vc availability
  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      credit.has_credit[vc] = credits[vc] != '0;
      if (vc % 2 == 0) begin
        credit.head_free[vc] = !busy[vc] && (credits[vc] == COUNT_W'(DEPTH));
      end else begin
        credit.head_free[vc] = !busy[vc] && credit.has_credit[vc];
      end
      returned[vc] = out_link.credit_valid && (out_link.credit_vc == VC_W'(vc));
      sent_first[vc] = send.first_valid && (send.first_vc == VC_INDEX_W'(vc));
      sent_second[vc] = send.second_valid && (send.second_vc == VC_INDEX_W'(vc));
    end
  end

  // credits and ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= {VCS{COUNT_W'(DEPTH)}};
      busy <= '0;
      owner <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        credits[vc] <= credits[vc] + COUNT_W'(returned[vc]) - COUNT_W'(sent_first[vc]) -
            COUNT_W'(sent_second[vc]);
        if (sent_first[vc]) begin
          if (send.first_head) begin
            busy[vc]  <= !send.first_tail;
            owner[vc] <= send.first_source;
          end else if (send.first_tail) begin
            busy[vc] <= 1'b0;
          end
        end else if (sent_second[vc]) begin
          if (send.second_head) begin
            busy[vc]  <= !send.second_tail;
            owner[vc] <= send.second_source;
          end else if (send.second_tail) begin
            busy[vc] <= 1'b0;
          end
        end
      end
    end
  end

  // free credits summed over the port for the adaptive choice
  always_comb begin
    sum_next = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      sum_next = sum_next + SUM_W'(credits[vc]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit.credit_sum <= '0;
    end else begin
      credit.credit_sum <= sum_next;
    end
  end

  // stage 3 select
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_vc_q <= '0;
      slot_head_q <= 1'b0;
      slot_top_q <= 1'b0;
      slot_source_q <= '0;
      slot_in_vc_q <= '0;
    end else begin
      slot_valid_q <= slot.valid;
      slot_vc_q <= slot.vc;
      slot_head_q <= slot.head;
      slot_top_q <= slot.top;
      slot_source_q <= slot.source;
      slot_in_vc_q <= slot.in_vc;
    end
  end

  // Both copies of the buffered flit are decoded and sent re-encoded from the value
  // used, so an error that arose in this buffer is counted here and nowhere after.
  phk_dual_select #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_select (
      .code_a       (slot.flit.ctrl_a),
      .code_b       (slot.flit.ctrl_b),
      .data         (ctrl),
      .code_fixed   (unused_ctrl_fixed),
      .corrected    (unused_ctrl_corrected),
      .corrected_any(ctrl_corrected),
      .repaired     (ctrl_repaired),
      .failed       (ctrl_failed)
  );

  phk_dual_select #(
      .DATA_BITS(HEADER_W)
  ) u_header_select (
      .code_a       (slot.flit.hdr_a),
      .code_b       (slot.flit.hdr_b),
      .data         (header),
      .code_fixed   (unused_header_fixed),
      .corrected    (unused_header_corrected),
      .corrected_any(header_corrected),
      .repaired     (header_repaired),
      .failed       (header_failed)
  );

  // a control word or head header lost in both copies poisons the packet, as on arrival
  always_comb begin
    ctrl_out = ctrl;
    ctrl_out.poison = ctrl.poison || ctrl_failed || (slot_head_q && header_failed);
  end

  phk_secded_enc #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_enc (
      .data(ctrl_out),
      .code(ctrl_code)
  );

  // copy errors, registered off the link path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.read_corrected <= 1'b0;
      slot.read_uncorrected <= 1'b0;
      slot.read_repaired <= 1'b0;
    end else begin
      slot.read_corrected <= slot_valid_q && (ctrl_corrected || (slot_head_q && header_corrected));
      slot.read_uncorrected <= slot_valid_q && (ctrl_failed || (slot_head_q && header_failed));
      slot.read_repaired <= slot_valid_q && (ctrl_repaired || (slot_head_q && header_repaired));
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid_q) begin
      slot.read_source <= slot_source_q;
      slot.read_vc <= slot_in_vc_q;
    end
  end

  // lookahead route for the neighbour
  always_comb begin
    int dest_x;
    int dest_y;
    dest_x = int'(header.dest[X_W-1:0]);
    dest_y = int'(header.dest[NODE_W-1:X_W]);
    header_out = header;
    if (PORT == int'(PORT_LOCAL)) begin
      header_out.route.dx = DIR_NONE;
      header_out.route.dy = DIR_NONE;
    end else begin
      header_out.route.dx = direction(dest_x, next_x);
      header_out.route.dy = direction(dest_y, next_y);
    end
  end

  phk_secded_enc #(
      .DATA_BITS(HEADER_W)
  ) u_header_enc (
      .data(header_out),
      .code(header_code)
  );

  // A head that left its front at the top level gets a stand-in birth that reads exactly
  // AGE_TOP on the link, because its own birth may already read 0 or have wrapped.
  assign link_epoch = time_epoch(now + 1'b1);
  assign top_birth = link_epoch - AGE_TOP;
  assign charged_birth = slot.flit.birth + EPOCH_W'(AGE_HOP);

  // Every hop moves the birth epoch AGE_HOP epochs later, so that a far packet does not
  // outrank near ones by its travel time alone. The level takes the hop off the clock
  // instead of the birth, so the level does not wait for the birth adder.
  always_comb begin
    flit_out.ctrl_a  = ctrl_code;
    flit_out.ctrl_b  = ctrl_code;
    flit_out.hdr_a   = slot_head_q ? header_code : slot.flit.hdr_a;
    flit_out.hdr_b   = slot_head_q ? header_code : slot.flit.hdr_b;
    flit_out.payload = slot.flit.payload;
    if (slot_top_q) begin
      flit_out.birth = top_birth;
      flit_out.level = AGE_W'(AGE_TOP);
    end else if (escape_clamp) begin
      flit_out.birth = escape_bound;
      flit_out.level = '0;
    end else begin
      flit_out.birth = charged_birth;
      flit_out.level = age_level(link_epoch - EPOCH_W'(AGE_HOP), slot.flit.birth);
    end
  end

  // output register onto the link
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_vc_q <= '0;
    end else begin
      link_valid_q <= slot_valid_q;
      link_vc_q <= slot_vc_q;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid_q) begin
      link_flit_q <= flit_out;
    end
  end

  assign out_link.valid = link_valid_q;
  assign out_link.vc = VC_W'(link_vc_q);
  assign out_link.flit = link_flit_q;

  // escape clamp of the fairness rule
  if (PORT != int'(PORT_LOCAL)) begin : gen_clamp
    logic [DISTANCE_W-1:0] head_distance;
    logic [DISTANCE_W-1:0] distance;
    logic [CLASSES-1:0][DISTANCE_W-1:0] distance_q;
    logic [CLASS_INDEX_W-1:0] slot_class;
    logic [EPOCH_W-1:0] charged_lead;

    // hops from the source of the packet to the neighbour
    always_comb begin
      int source_x;
      int source_y;
      int span_x;
      int span_y;
      source_x = int'(header.src[X_W-1:0]);
      source_y = int'(header.src[NODE_W-1:X_W]);
      span_x = (source_x > next_x) ? source_x - next_x : next_x - source_x;
      span_y = (source_y > next_y) ? source_y - next_y : next_y - source_y;
      head_distance = DISTANCE_W'(span_x + span_y);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        distance_q <= '0;
      end else if (slot_valid_q && slot_head_q && slot_vc_q[0]) begin
        distance_q[slot_class] <= head_distance;
      end
    end

    assign slot_class = CLASS_INDEX_W'(slot_vc_q >> 1);
    assign distance = slot_head_q ? head_distance : distance_q[slot_class];
    assign escape_bound = link_epoch + EPOCH_W'(1) + EPOCH_W'(AGE_HOP * distance);

    // The charged birth is later than the bound when it leads it by 1 to BAND epochs, the
    // range that reads as level 0. Its lead over the link epoch is taken from the buffer
    // read alone and compared with the hop term, so the header decode meets only a compare.
    assign charged_lead = charged_birth - link_epoch - EPOCH_W'(1);
    assign escape_clamp = fair_on && slot_vc_q[0] &&
        (charged_lead > EPOCH_W'(AGE_HOP * distance)) &&
        (charged_lead <= EPOCH_W'(AGE_HOP * distance) + EPOCH_W'(BAND));
  end else begin : gen_no_clamp
    assign escape_bound = '0;
    assign escape_clamp = 1'b0;
  end

endmodule
