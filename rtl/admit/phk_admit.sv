module phk_admit
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic            [NODE_W-1:0] node_id,
    input logic            [TIME_W-1:0] now,
    // verilator lint_off UNUSEDSIGNAL
    // admission reads no configuration field and keeps the port for a uniform contract
    input cfg_t                         cfg,
    // verilator lint_on UNUSEDSIGNAL
          phk_inject_if.rx              inject,
          phk_link_if.tx                to_router,
          phk_ack_if.rx                 ack_in,
          phk_stat_if.unit              stat
);

  localparam int unsigned NODES = MESH_X * MESH_Y;
  localparam int unsigned X_W = $clog2(MESH_X);
  localparam int unsigned DEST_W = $clog2(NODES);
  localparam int unsigned FLOWS = NODES * NUM_CLASSES;
  localparam int unsigned FLOW_W = DEST_W + CLASS_W;
  localparam int unsigned RES_FLITS = PAGE_FLITS * res_pages(NODES);
  localparam int unsigned ORDERED_W = 8;
  localparam int unsigned SINGLE_W = 2;
  localparam int unsigned CREDIT_W = $clog2(VC_DEPTH + 1);
  localparam logic [ORDERED_W-1:0] ORDERED_MAX = '1;
  // incoming flit
  inject_flit_t              in_flit;
  logic                      in_head;
  logic                      in_tail;
  logic         [DEST_W-1:0] head_dest;
  logic         [FLOW_W-1:0] head_flow;

  assign in_flit   = inject.flit;
  assign in_head   = in_flit.ctrl.ftype[0];
  assign in_tail   = in_flit.ctrl.ftype[1];
  assign head_dest = in_flit.hdr.dest[DEST_W-1:0];
  assign head_flow = {head_dest, in_flit.hdr.cls};

  // flow tables
  logic  [    SEQ_W-1:0] seq_table        [  FLOWS];
  logic  [ SINGLE_W-1:0] open_count       [  FLOWS];
  logic  [ORDERED_W-1:0] ordered_count    [  FLOWS];
  logic  [ SINGLE_W-1:0] reserved_count   [  FLOWS];
  logic  [    NODES-1:0] reservation_held;

  // updates of the previous cycle, applied now and forwarded to the read
  logic                  send_valid;
  logic  [   FLOW_W-1:0] send_flow;
  mode_e                 send_mode;
  logic                  ack_valid;
  logic  [   FLOW_W-1:0] ack_flow;
  mode_e                 ack_mode;
  logic                  ack_sequenced;
  logic                  ack_release;

  // link state
  logic  [ CREDIT_W-1:0] credits          [NUM_VCS];
  logic                  in_packet;
  logic  [     VC_W-1:0] packet_vc;
  logic                  waited;

  // forwarded reads for the presented head
  logic                  send_hit;
  logic                  ack_hit;
  logic  [    SEQ_W-1:0] seq_now;
  logic                  open_busy;
  logic                  ordered_busy;
  logic                  ordered_full;
  logic                  reserved_busy;
  logic                  held_now;

  function automatic logic [ORDERED_W-1:0] forward_count(logic [ORDERED_W-1:0] count, logic up,
                                                         logic down);
    if (up && !down) return count + 1'b1;
    if (down && !up && count != '0) return count - 1'b1;
    return count;
  endfunction

  logic [ORDERED_W-1:0] open_now;
  logic [ORDERED_W-1:0] ordered_now;
  logic [ORDERED_W-1:0] reserved_now;

  assign send_hit = send_valid && (send_flow == head_flow);
  assign ack_hit = ack_valid && ack_sequenced && (ack_flow == head_flow);
  assign seq_now = seq_table[head_flow] + SEQ_W'(send_hit);

  assign open_now = forward_count(
      ORDERED_W'(open_count[head_flow]),
      send_hit && (send_mode == MODE_OPEN),
      ack_hit && (ack_mode == MODE_OPEN)
  );
  assign ordered_now = forward_count(
      ordered_count[head_flow],
      send_hit && (send_mode == MODE_ORDERED),
      ack_hit && (ack_mode == MODE_ORDERED)
  );
  assign reserved_now = forward_count(
      ORDERED_W'(reserved_count[head_flow]),
      send_hit && (send_mode == MODE_RESERVED),
      ack_hit && (ack_mode == MODE_RESERVED)
  );

  assign open_busy = (open_now != '0);
  assign ordered_busy = (ordered_now != '0);
  assign ordered_full = (ordered_now == ORDERED_MAX);
  assign reserved_busy = (reserved_now != '0);

  // A reserved send of the previous cycle wins over a release in the same cycle. The
  // send was decided with the reservation free, so the release cannot be its own.
  assign held_now = (reservation_held[head_dest]
                     && !(ack_valid && ack_release && (ack_flow[FLOW_W-1:CLASS_W] == head_dest)))
      || (send_valid && (send_mode == MODE_RESERVED)
          && (send_flow[FLOW_W-1:CLASS_W] == head_dest));

  // admission mode
  logic  head_wait;
  mode_e head_mode;
  logic  head_fits;

  // a port holds no reservation for its own traffic
  assign head_fits = (in_flit.hdr.len <= LEN_W'(RES_FLITS)) && (head_dest != node_id[DEST_W-1:0]);

  always_comb begin
    head_wait = 1'b0;
    head_mode = MODE_OPEN;
    if (!open_busy && !ordered_busy && !reserved_busy && !waited) begin
      head_mode = MODE_OPEN;
    end else if (!open_busy && !reserved_busy && !ordered_full) begin
      head_mode = MODE_ORDERED;
    end else if (!held_now && head_fits) begin
      head_mode = MODE_RESERVED;
    end else begin
      head_wait = 1'b1;
    end
  end

  // virtual channel and credits
  logic [VC_W-1:0] head_vc;
  logic            head_vc_free;
  logic [VC_W-1:0] flit_vc;
  logic            head_go;
  logic            body_go;
  logic            accept;

  assign head_vc = (head_mode == MODE_ORDERED) ? escape_vc(
      in_flit.hdr.cls
  ) : adaptive_vc(
      in_flit.hdr.cls
  );

  // A head may follow a tail into either vc of the local link with one credit. A packet
  // waiting in the local input holds no other vc, so the adaptive vcs need not be atomic here.
  assign head_vc_free = (credits[head_vc] != '0);

  assign head_go = rst_n && inject.valid && !in_packet && in_head && !head_wait && head_vc_free;
  assign body_go = rst_n && inject.valid && in_packet && (credits[packet_vc] != '0);
  assign accept = head_go || body_go;
  assign flit_vc = in_packet ? packet_vc : head_vc;

  assign inject.ready = rst_n && (in_packet ? (credits[packet_vc] != '0)
                                            : (in_head && !head_wait && head_vc_free));

  // packet and wait state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      packet_vc <= '0;
      waited    <= 1'b0;
    end else begin
      if (head_go) begin
        in_packet <= !in_tail;
        packet_vc <= head_vc;
      end else if (body_go && in_tail) begin
        in_packet <= 1'b0;
      end

      if (head_go) begin
        waited <= 1'b0;
      end else if (inject.valid && !in_packet && in_head && head_wait) begin
        waited <= 1'b1;
      end
    end
  end

  // credit counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        credits[vc] <= CREDIT_W'(VC_DEPTH);
      end
    end else begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        if (accept && (flit_vc == VC_W'(vc))
            && !(to_router.credit_valid && (to_router.credit_vc == VC_W'(vc)))) begin
          credits[vc] <= credits[vc] - 1'b1;
        end else if (!(accept && (flit_vc == VC_W'(vc)))
                     && to_router.credit_valid && (to_router.credit_vc == VC_W'(vc))) begin
          credits[vc] <= credits[vc] + 1'b1;
        end
      end
    end
  end

  // outgoing header and control
  header_t      out_hdr;
  ctrl_code_t   ctrl_code;
  header_code_t hdr_code;
  route_t       first_route;

  assign first_route = route_between(NODE_W'(head_dest), node_id, X_W);

  always_comb begin
    out_hdr = '0;
    if (!in_packet) begin
      out_hdr.dest  = in_flit.hdr.dest;
      out_hdr.src   = node_id;
      out_hdr.cls   = in_flit.hdr.cls;
      out_hdr.seq   = seq_now;
      out_hdr.len   = in_flit.hdr.len;
      out_hdr.mode  = head_mode;
      out_hdr.route = first_route;
    end
  end

  phk_secded_enc #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_enc (
      .data(in_flit.ctrl),
      .code(ctrl_code)
  );

  phk_secded_enc #(
      .DATA_BITS(HEADER_W)
  ) u_hdr_enc (
      .data(out_hdr),
      .code(hdr_code)
  );

  // local link register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      to_router.valid <= 1'b0;
    end else begin
      to_router.valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      to_router.vc           <= flit_vc;
      to_router.flit.ctrl_a  <= ctrl_code;
      to_router.flit.ctrl_b  <= ctrl_code;
      to_router.flit.hdr_a   <= hdr_code;
      to_router.flit.hdr_b   <= hdr_code;
      to_router.flit.birth   <= time_epoch(in_flit.birth);
      to_router.flit.level   <= age_level(time_epoch(now + 1'b1), time_epoch(in_flit.birth));
      to_router.flit.payload <= in_flit.payload;
    end
  end

  // acknowledgements are always accepted
  assign ack_in.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_valid    <= 1'b0;
      send_flow     <= '0;
      send_mode     <= MODE_OPEN;
      ack_valid     <= 1'b0;
      ack_flow      <= '0;
      ack_mode      <= MODE_OPEN;
      ack_sequenced <= 1'b0;
      ack_release   <= 1'b0;
    end else begin
      send_valid    <= head_go;
      send_flow     <= head_flow;
      send_mode     <= head_mode;
      ack_valid     <= ack_in.valid && (ack_in.msg.kind != ACK_NONE);
      ack_flow      <= {ack_in.msg.acker[DEST_W-1:0], ack_in.msg.cls};
      ack_mode      <= ack_in.msg.mode;
      ack_sequenced <= ack_in.msg.kind[0];
      ack_release   <= ack_in.msg.kind[1];
    end
  end

  // table updates
  logic [FLOWS-1:0] count_underflow;
  logic [NODES-1:0] release_unheld;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int flow = 0; flow < FLOWS; flow ++) begin
        seq_table[flow]      <= '0;
        open_count[flow]     <= '0;
        ordered_count[flow]  <= '0;
        reserved_count[flow] <= '0;
      end
    end else begin
      for (int flow = 0; flow < FLOWS; flow ++) begin
        if (send_valid && (send_flow == FLOW_W'(flow))) begin
          seq_table[flow] <= seq_table[flow] + 1'b1;
        end
        open_count[flow] <= SINGLE_W'(forward_count(
            ORDERED_W'(open_count[flow]),
            send_valid && (send_flow == FLOW_W'(flow)) && (send_mode == MODE_OPEN),
            ack_valid && ack_sequenced && (ack_flow == FLOW_W'(flow)) && (ack_mode == MODE_OPEN)
        ));
        ordered_count[flow] <= forward_count(
            ordered_count[flow],
            send_valid && (send_flow == FLOW_W'(flow)) && (send_mode == MODE_ORDERED),
            ack_valid && ack_sequenced && (ack_flow == FLOW_W'(flow)) && (ack_mode == MODE_ORDERED)
        );
        reserved_count[flow] <= SINGLE_W'(forward_count(
            ORDERED_W'(reserved_count[flow]),
            send_valid && (send_flow == FLOW_W'(flow)) && (send_mode == MODE_RESERVED),
            ack_valid && ack_sequenced && (ack_flow == FLOW_W'(flow)) && (ack_mode == MODE_RESERVED)
        ));
      end
    end
  end

  always_comb begin
    for (int flow = 0; flow < FLOWS; flow ++) begin
      count_underflow[flow] = 1'b0;
      if (ack_valid && ack_sequenced && (ack_flow == FLOW_W'(flow))
          && !(send_valid && (send_flow == FLOW_W'(flow)) && (send_mode == ack_mode))) begin
        unique case (ack_mode)
          MODE_OPEN:     count_underflow[flow] = (open_count[flow] == '0);
          MODE_ORDERED:  count_underflow[flow] = (ordered_count[flow] == '0);
          MODE_RESERVED: count_underflow[flow] = (reserved_count[flow] == '0);
          default:       count_underflow[flow] = 1'b1;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reservation_held <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        if (send_valid && (send_mode == MODE_RESERVED)
            && (send_flow[FLOW_W-1:CLASS_W] == DEST_W'(node))) begin
          reservation_held[node] <= 1'b1;
        end else if (ack_valid && ack_release && (ack_flow[FLOW_W-1:CLASS_W] == DEST_W'(node))) begin
          reservation_held[node] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      release_unheld[node] = ack_valid && ack_release
          && (ack_flow[FLOW_W-1:CLASS_W] == DEST_W'(node)) && !reservation_held[node]
          && !(send_valid && (send_mode == MODE_RESERVED)
               && (send_flow[FLOW_W-1:CLASS_W] == DEST_W'(node)));
    end
  end

  // statistics and errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.inc <= '0;
      stat.err <= '0;
    end else begin
      stat.inc <= '0;
      stat.inc[CNT_ADMIT_WAITS] <= INC_W'(inject.valid && !in_packet && in_head && head_wait
                                          && !waited);
      stat.inc[CNT_OPEN_SENT] <= INC_W'(head_go && (head_mode == MODE_OPEN));
      stat.inc[CNT_ORDERED_SENT] <= INC_W'(head_go && (head_mode == MODE_ORDERED));
      stat.inc[CNT_RESERVED_SENT] <= INC_W'(head_go && (head_mode == MODE_RESERVED));

      stat.err <= '0;
      if ((count_underflow != '0) || (release_unheld != '0)) begin
        stat.err.valid <= 1'b1;
        stat.err.kind <= ERR_PROTOCOL;
        stat.err.detail <= DETAIL_W'({
          8'(ack_flow[FLOW_W-1:CLASS_W]),
          4'(ack_flow[CLASS_W-1:0]),
          ack_sequenced,
          ack_release,
          ack_mode
        });
      end
    end
  end

endmodule
