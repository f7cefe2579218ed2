module phk_admit
  import phk_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic            [   NODE_W-1:0] node_id,
    input  logic            [   TIME_W-1:0] now,
    // verilator lint_off UNUSEDSIGNAL
    // admission reads only the flow reset command and the fairness fields
    input  cfg_t                            cfg,
    // verilator lint_on UNUSEDSIGNAL
           phk_inject_if.rx                 inject,
           phk_link_if.tx                   to_router,
           phk_ack_if.rx                    ack_in,
           phk_stat_if.unit                 stat,
    output logic            [MAX_NODES-1:0] drained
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
  localparam logic [2:0] ECC_PLACE_TABLE = 3'd7;
  localparam logic [2:0] TABLE_SENT = 3'd0;
  localparam logic [2:0] TABLE_ACKED = 3'd1;
  localparam int unsigned NODE_LIMIT = NODES;
  localparam int unsigned IDLE_PERIOD_W = idle_period_w(NODES);
  localparam int unsigned STALL_COUNT_W = $clog2(ESCAPE_STALL_CYCLES + 1);
  // four classes of 255 ordered packets, and the one reserved packet of the destination
  localparam int unsigned IN_FLIGHT_W = $clog2(NUM_CLASSES * 255 + 2);

  // lead in 1/16 cycle, up to 64 epochs of 256
  localparam int unsigned LEAD_W = 15;
  localparam int unsigned CHARGE_W = LEN_W + FAIR_PERIOD_W;
  localparam logic [LEAD_W-1:0] LEAD_CYCLE = LEAD_W'(16);
  localparam logic [LEAD_W-1:0] LEAD_MAX = LEAD_W'(FAIR_WINDOW_MAX * 256);

  typedef struct packed {
    logic [SINGLE_W-1:0]  open;
    logic [ORDERED_W-1:0] ordered;
    logic [SINGLE_W-1:0]  reserved;
  } counts_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    counts_t          counts;
  } sent_t;

  // staged flit, decided a cycle after the ingress hands it over
  inject_flit_t              in_flit;
  logic                      stage_valid;
  logic                      stage_fresh;
  logic                      load;
  logic                      next_head;
  logic         [FLOW_W-1:0] next_flow;
  logic                      in_head;
  logic                      in_tail;
  logic         [DEST_W-1:0] head_dest;
  logic         [FLOW_W-1:0] head_flow;

  assign next_head = inject.flit.ctrl.ftype[0];
  assign next_flow = {inject.flit.hdr.dest[DEST_W-1:0], inject.flit.hdr.cls};
  assign in_head   = in_flit.ctrl.ftype[0];
  assign in_tail   = in_flit.ctrl.ftype[1];
  assign head_dest = in_flit.hdr.dest[DEST_W-1:0];
  assign head_flow = {head_dest, in_flit.hdr.cls};

  // Sends and acknowledgements count in separate tables, so both can be written in one
  // cycle. A flow's outstanding packets per mode are its sent count less its acknowledged
  // count, modulo the field width.
  logic    [   NODES-1:0] reservation_held;
  logic    [   FLOWS-1:0] sent_known;
  logic    [   FLOWS-1:0] acked_known;

  // flows whose table word was lost in both copies, and the software reset that clears them
  logic    [   FLOWS-1:0] fenced_q;
  logic                   dropping;
  logic                   reset_hit;
  logic                   fence_hit;
  logic    [  FLOW_W-1:0] reset_flow;

  // table writes, each applied a cycle after it is decided
  logic                   send_valid;
  logic                   send_write;
  logic    [  FLOW_W-1:0] send_flow;
  mode_e                  send_mode;
  mode_e                  send_last_mode;
  sent_t                  send_entry;
  logic                   send_last;
  logic                   send_last_write;
  logic    [  FLOW_W-1:0] send_last_flow;
  sent_t                  send_last_entry;
  logic                   acked_write;
  logic    [  FLOW_W-1:0] acked_write_flow;
  counts_t                acked_write_entry;
  logic                   acked_last;
  logic    [  FLOW_W-1:0] acked_last_flow;
  counts_t                acked_last_entry;

  // acknowledgement of the previous cycle
  logic                   ack_valid;
  logic    [  FLOW_W-1:0] ack_flow;
  mode_e                  ack_mode;
  logic                   ack_sequenced;
  logic                   ack_release;
  logic                   ack_read;
  logic    [  FLOW_W-1:0] ack_in_flow;

  // link state
  logic    [CREDIT_W-1:0] credits            [NUM_VCS];
  logic                   in_packet;
  logic    [    VC_W-1:0] packet_vc;
  logic                   waited;

  // table reads
  sent_t                  sent_head_read;
  counts_t                sent_ack_read;
  counts_t                acked_head_read;
  counts_t                acked_ack_read;
  logic    [         3:0] read_checked;
  logic    [         3:0] read_corrected;
  logic    [         3:0] read_double;
  logic    [         3:0] read_lost;
  logic                   head_sent_known_q;
  logic                   head_acked_known_q;
  logic                   ack_sent_known_q;
  logic                   ack_acked_known_q;

  assign ack_read = rst_n && ack_in.valid && ack_in.msg.kind[0];
  assign ack_in_flow = {ack_in.msg.acker[DEST_W-1:0], ack_in.msg.cls};

  assign reset_hit = cfg.flow_reset.valid && (cfg.flow_reset.src == node_id) &&
      (32'(cfg.flow_reset.dest) < NODE_LIMIT);
  assign fence_hit = cfg.flow_reset.fence && (cfg.flow_reset.src == node_id) &&
      (32'(cfg.flow_reset.dest) < NODE_LIMIT);
  assign reset_flow = {cfg.flow_reset.dest[DEST_W-1:0], cfg.flow_reset.cls};

  // words of a reset flow still held in registers
  logic staged_reset;
  logic send_reset;
  logic ack_stage_reset;
  logic acked_reset;

  assign staged_reset = reset_hit && (reset_flow == head_flow);
  assign send_reset = reset_hit && (reset_flow == send_flow);
  assign ack_stage_reset = reset_hit && (reset_flow == ack_flow);
  assign acked_reset = reset_hit && (reset_flow == acked_write_flow);

  phk_ram_ecc #(
      .WIDTH        ($bits(sent_t)),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_sent_head (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && send_write),
      .wr_addr     (send_flow),
      .wr_data     (send_entry),
      .rd_en       (load && next_head),
      .rd_addr     (next_flow),
      .rd_data     (sent_head_read),
      .rd_check    (read_checked[0]),
      .rd_corrected(read_corrected[0]),
      .rd_double   (read_double[0]),
      .rd_lost     (read_lost[0])
  );

  phk_ram_ecc #(
      .WIDTH        ($bits(counts_t)),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_acked_head (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && acked_write),
      .wr_addr     (acked_write_flow),
      .wr_data     (acked_write_entry),
      .rd_en       (load && next_head),
      .rd_addr     (next_flow),
      .rd_data     (acked_head_read),
      .rd_check    (read_checked[1]),
      .rd_corrected(read_corrected[1]),
      .rd_double   (read_double[1]),
      .rd_lost     (read_lost[1])
  );

  // the acknowledgement side needs no sequence number
  phk_ram_ecc #(
      .WIDTH        ($bits(counts_t)),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_sent_ack (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && send_write),
      .wr_addr     (send_flow),
      .wr_data     (send_entry.counts),
      .rd_en       (ack_read),
      .rd_addr     (ack_in_flow),
      .rd_data     (sent_ack_read),
      .rd_check    (read_checked[2]),
      .rd_corrected(read_corrected[2]),
      .rd_double   (read_double[2]),
      .rd_lost     (read_lost[2])
  );

  phk_ram_ecc #(
      .WIDTH        ($bits(counts_t)),
      .DEPTH        (FLOWS),
      .FLOP_MAX_BITS(0)
  ) u_acked_ack (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (rst_n && acked_write),
      .wr_addr     (acked_write_flow),
      .wr_data     (acked_write_entry),
      .rd_en       (ack_read),
      .rd_addr     (ack_in_flow),
      .rd_data     (acked_ack_read),
      .rd_check    (read_checked[3]),
      .rd_corrected(read_corrected[3]),
      .rd_double   (read_double[3]),
      .rd_lost     (read_lost[3])
  );

  // A flow has no entry until its first write, so the RAM words are ignored until then. A
  // flow reset clears the flags, which also hides a damaged word until the next write.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_known  <= '0;
      acked_known <= '0;
    end else begin
      if (send_write) sent_known[send_flow] <= 1'b1;
      if (acked_write) acked_known[acked_write_flow] <= 1'b1;
      if (reset_hit) begin
        sent_known[reset_flow]  <= 1'b0;
        acked_known[reset_flow] <= 1'b0;
      end
    end
  end

  // a read in the cycle of a flow reset already sees the flow as reset
  logic head_reset;
  logic ack_reset;

  assign head_reset = reset_hit && (reset_flow == next_flow);
  assign ack_reset  = reset_hit && (reset_flow == ack_in_flow);

  always_ff @(posedge clk) begin
    head_sent_known_q  <= sent_known[next_flow] && !head_reset;
    head_acked_known_q <= acked_known[next_flow] && !head_reset;
    ack_sent_known_q   <= sent_known[ack_in_flow] && !ack_reset;
    ack_acked_known_q  <= acked_known[ack_in_flow] && !ack_reset;
  end

  // staged head entry
  sent_t   sent_base;
  sent_t   sent_now;
  sent_t   sent_q;
  counts_t acked_base;
  counts_t acked_now;
  counts_t acked_q;

  // The read of a fresh head misses the writes of its load cycle and of this cycle, and a
  // waiting head keeps its entry in a register that follows the writes to its flow.
  always_comb begin
    if (stage_fresh) begin
      if (send_last_write && (send_last_flow == head_flow)) begin
        sent_base = send_last_entry;
      end else begin
        sent_base = head_sent_known_q ? sent_head_read : '0;
      end
      if (acked_last && (acked_last_flow == head_flow)) begin
        acked_base = acked_last_entry;
      end else begin
        acked_base = head_acked_known_q ? acked_head_read : '0;
      end
    end else begin
      sent_base  = sent_q;
      acked_base = acked_q;
    end
    sent_now  = (send_write && (send_flow == head_flow)) ? send_entry : sent_base;
    acked_now = (acked_write && (acked_write_flow == head_flow)) ? acked_write_entry : acked_base;
  end

  // A waiting head of a reset flow is decided from then on as a fresh head after the reset
  // would be, because the acknowledgements it waits for no longer reach its flow's counts.
  always_ff @(posedge clk) begin
    sent_q  <= staged_reset ? '0 : sent_now;
    acked_q <= staged_reset ? '0 : acked_now;
  end

  logic [SEQ_W-1:0] seq_now;
  logic             open_busy;
  logic             ordered_busy;
  logic             ordered_full;
  logic             reserved_busy;
  logic             held_now;

  assign seq_now = sent_now.seq;
  assign open_busy = (sent_now.counts.open != acked_now.open);
  assign ordered_busy = (sent_now.counts.ordered != acked_now.ordered);
  assign ordered_full = (sent_now.counts.ordered - acked_now.ordered == ORDERED_MAX);
  assign reserved_busy = (sent_now.counts.reserved != acked_now.reserved);

  // only an expected release frees the reservation for this head
  logic [NODES-1:0] release_unheld;
  logic [NODES-1:0] reserving;

  assign held_now = (reservation_held[head_dest]
                     && !(ack_valid && ack_release && (ack_flow[FLOW_W-1:CLASS_W] == head_dest)
                          && !release_unheld[head_dest]))
      || reserving[head_dest];

  // flows with a head sent in this idle period, and in this or the previous one
  logic [FLOWS-1:0] sent_this_period;
  logic [FLOWS-1:0] sent_recently;
  logic [FLOWS-1:0] send_hit;
  logic             period_start;
  logic             period_end;
  logic             head_idle;

  assign period_start = (now[IDLE_PERIOD_W-1:0] == '0);
  assign period_end   = (now[IDLE_PERIOD_W-1:0] == '1);

  // Sends are taken from the table write a cycle late, to keep the decision off these flops. A
  // send from the last cycle of a period therefore arrives in the first cycle of the next.
  always_comb begin
    for (int flow = 0; flow < FLOWS; flow ++) begin
      send_hit[flow] = send_valid && (send_flow == FLOW_W'(flow));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_this_period <= '0;
      sent_recently    <= '0;
    end else if (period_end) begin
      sent_this_period <= '0;
      sent_recently    <= sent_this_period | send_hit;
    end else begin
      sent_this_period <= period_start ? '0 : (sent_this_period | send_hit);
      sent_recently    <= sent_recently | send_hit;
    end
  end

  // A class whose local escape vc has held flits without a credit back for the stall time
  // treats its flows as idle, so a flow with nothing outstanding goes open round the stall.
  logic [NUM_CLASSES-1:0][STALL_COUNT_W-1:0] escape_stall_count;
  logic [NUM_CLASSES-1:0]                    escape_held;
  logic [NUM_CLASSES-1:0]                    escape_credited;
  logic [NUM_CLASSES-1:0]                    escape_stalled;

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      escape_held[cls] = (credits[escape_vc(CLASS_W'(cls))] != CREDIT_W'(VC_DEPTH));
      escape_credited[cls] = to_router.credit_valid &&
          (to_router.credit_vc == escape_vc(CLASS_W'(cls)));
      escape_stalled[cls] = (escape_stall_count[cls] == STALL_COUNT_W'(ESCAPE_STALL_CYCLES));
    end
  end

  always_ff @(posedge clk) begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if (!rst_n || !escape_held[cls] || escape_credited[cls]) begin
        escape_stall_count[cls] <= '0;
      end else if (!escape_stalled[cls]) begin
        escape_stall_count[cls] <= escape_stall_count[cls] + 1'b1;
      end
    end
  end

  assign head_idle = (!sent_recently[head_flow] && !(send_valid && (send_flow == head_flow)))
      || escape_stalled[in_flit.hdr.cls];

  // admission mode
  logic  head_wait;
  mode_e head_mode;
  logic  head_fits;

  // a port holds no reservation for its own traffic
  assign head_fits = (in_flit.hdr.len <= LEN_W'(RES_FLITS)) && (head_dest != node_id[DEST_W-1:0]);

  always_comb begin
    head_wait = 1'b0;
    head_mode = MODE_OPEN;
    if (!open_busy && !ordered_busy && !reserved_busy && !waited && head_idle) begin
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
  logic            drop_go;
  logic            body_drop;
  logic            send;
  logic            accept;
  logic            head_lost;
  logic            head_fenced;

  assign head_vc = (head_mode == MODE_ORDERED) ? escape_vc(
      in_flit.hdr.cls
  ) : adaptive_vc(
      in_flit.hdr.cls
  );

  // A head may follow a tail into either vc of the local link with one credit. A packet
  // waiting in the local input holds no other vc, so the adaptive vcs need not be atomic here.
  assign head_vc_free = (credits[head_vc] != '0);

  // a fenced head and the rest of its frame leave the stage without a credit
  assign head_fenced = fenced_q[head_flow] || head_lost;
  assign head_go = rst_n && stage_valid && !in_packet && in_head && !head_fenced && !head_wait &&
      head_vc_free;
  assign body_go = rst_n && stage_valid && in_packet && (credits[packet_vc] != '0);
  assign drop_go = rst_n && stage_valid && !in_packet && !dropping && in_head && head_fenced;
  assign body_drop = rst_n && stage_valid && dropping;
  assign send = head_go || body_go;
  assign accept = send || drop_go || body_drop;
  assign flit_vc = in_packet ? packet_vc : head_vc;

  // stage register
  assign inject.ready = rst_n && (!stage_valid || accept);
  assign load = inject.valid && inject.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_fresh <= 1'b0;
    end else begin
      stage_valid <= load || (stage_valid && !accept);
      stage_fresh <= load && next_head;
    end
  end

  always_ff @(posedge clk) begin
    if (load) in_flit <= inject.flit;
  end

  // fair share lead
  logic                     fair_on;
  logic [FAIR_WINDOW_W-1:0] window_epochs;
  logic [       LEAD_W-1:0] lead_cap;
  logic [     CHARGE_W-1:0] charge_product;
  logic [       LEAD_W-1:0] charge;
  logic [       LEAD_W-1:0] lead;
  logic [         LEAD_W:0] lead_sum;
  logic [       LEAD_W-1:0] lead_decayed;
  logic [       LEAD_W-1:0] lead_next;

  assign fair_on = (cfg.fair_period != '0) && (cfg.fair_window != '0);
  assign window_epochs = (32'(cfg.fair_window) > FAIR_WINDOW_MAX) ? FAIR_WINDOW_W'(FAIR_WINDOW_MAX) :
      cfg.fair_window;
  assign lead_cap = LEAD_W'({window_epochs, 8'd0});

  // The charge of a head is multiplied out as it loads, so the send cycle only adds. It
  // saturates at the largest lead and not at the window of the load cycle, because the window
  // of the send cycle caps the sum.
  assign charge_product = CHARGE_W'(inject.flit.hdr.len) * CHARGE_W'(cfg.fair_period);

  always_ff @(posedge clk) begin
    if (load && next_head) begin
      charge <= (charge_product >= CHARGE_W'(LEAD_MAX)) ? LEAD_MAX : LEAD_W'(charge_product);
    end
  end

  assign lead_sum = (LEAD_W + 1)'(lead) + (LEAD_W + 1)'(charge);
  assign lead_decayed = (lead > LEAD_CYCLE) ? lead - LEAD_CYCLE : '0;

  always_comb begin
    if (head_go) begin
      lead_next = (lead_sum >= (LEAD_W + 1)'(lead_cap)) ? lead_cap : LEAD_W'(lead_sum);
    end else begin
      lead_next = (lead_decayed > lead_cap) ? lead_cap : lead_decayed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !fair_on) begin
      lead <= '0;
    end else begin
      lead <= lead_next;
    end
  end

  // A head sent with a lead is stamped that far past its presentation time, so a wait at
  // admission still counts. Ordered packets keep their presentation time, because they cannot
  // leave the escape vc.
  // The rest of a stamped packet carries the stamp of its head. Flits of any other packet carry
  // their own birth, which the ingress gives every beat of a frame.
  logic [ TIME_W-1:0] lead_birth;
  logic               head_stamped;
  logic               packet_stamped;
  logic [EPOCH_W-1:0] packet_birth;
  logic               flit_stamped;
  logic [EPOCH_W-1:0] stamp_epoch;
  logic [EPOCH_W-1:0] own_epoch;
  logic [EPOCH_W-1:0] link_epoch;
  logic [EPOCH_W-1:0] flit_birth;
  logic [  AGE_W-1:0] stamp_level;
  logic [  AGE_W-1:0] own_level;
  logic [  AGE_W-1:0] flit_level;

  assign lead_birth   = in_flit.birth + TIME_W'(lead[LEAD_W-1:4]);
  assign head_stamped = fair_on && (lead != '0) && (head_mode != MODE_ORDERED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_stamped <= 1'b0;
    end else if (head_go) begin
      packet_stamped <= head_stamped;
    end
  end

  always_ff @(posedge clk) begin
    if (head_go) packet_birth <= time_epoch(lead_birth);
  end

  // both levels are worked out ahead of the admission mode, which only selects
  assign flit_stamped = in_packet ? packet_stamped : head_stamped;
  assign stamp_epoch = in_packet ? packet_birth : time_epoch(lead_birth);
  assign own_epoch = time_epoch(in_flit.birth);
  assign link_epoch = time_epoch(now + 1'b1);
  assign flit_birth = flit_stamped ? stamp_epoch : own_epoch;
  assign stamp_level = age_level(link_epoch, stamp_epoch);
  assign own_level = age_level(link_epoch, own_epoch);
  assign flit_level = flit_stamped ? stamp_level : own_level;

  // packet and wait state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      packet_vc <= '0;
      waited    <= 1'b0;
      dropping  <= 1'b0;
    end else begin
      if (head_go) begin
        in_packet <= !in_tail;
        packet_vc <= head_vc;
      end else if (body_go && in_tail) begin
        in_packet <= 1'b0;
      end

      if (drop_go) begin
        dropping <= !in_tail;
      end else if (body_drop && in_tail) begin
        dropping <= 1'b0;
      end

      if (head_go || drop_go) begin
        waited <= 1'b0;
      end else if (stage_valid && !in_packet && in_head && head_wait) begin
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
        if (send && (flit_vc == VC_W'(vc))
            && !(to_router.credit_valid && (to_router.credit_vc == VC_W'(vc)))) begin
          credits[vc] <= credits[vc] - 1'b1;
        end else if (!(send && (flit_vc == VC_W'(vc)))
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
      to_router.valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      to_router.vc           <= flit_vc;
      to_router.flit.ctrl_a  <= ctrl_code;
      to_router.flit.ctrl_b  <= ctrl_code;
      to_router.flit.hdr_a   <= hdr_code;
      to_router.flit.hdr_b   <= hdr_code;
      to_router.flit.birth   <= flit_birth;
      to_router.flit.level   <= flit_level;
      to_router.flit.payload <= in_flit.payload;
    end
  end

  // acknowledgements are always accepted
  assign ack_in.ready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_valid     <= 1'b0;
      ack_flow      <= '0;
      ack_mode      <= MODE_OPEN;
      ack_sequenced <= 1'b0;
      ack_release   <= 1'b0;
    end else begin
      ack_valid     <= ack_in.valid && (ack_in.msg.kind != ACK_NONE);
      ack_flow      <= ack_in_flow;
      ack_mode      <= ack_in.msg.mode;
      ack_sequenced <= ack_in.msg.kind[0];
      ack_release   <= ack_in.msg.kind[1];
    end
  end

  // send table update
  sent_t send_next;

  always_comb begin
    send_next = sent_now;
    send_next.seq = sent_now.seq + 1'b1;
    unique case (head_mode)
      MODE_ORDERED:  send_next.counts.ordered = sent_now.counts.ordered + 1'b1;
      MODE_RESERVED: send_next.counts.reserved = sent_now.counts.reserved + 1'b1;
      default:       send_next.counts.open = sent_now.counts.open + 1'b1;
    endcase
  end

  // acknowledged table update, with the two writes before it forwarded
  logic    ack_lost;
  logic    ack_fenced;
  counts_t ack_sent;
  counts_t ack_acked;
  counts_t acked_next;
  logic    count_underflow;

  always_comb begin
    if (send_write && (send_flow == ack_flow)) begin
      ack_sent = send_entry.counts;
    end else if (send_last_write && (send_last_flow == ack_flow)) begin
      ack_sent = send_last_entry.counts;
    end else begin
      ack_sent = ack_sent_known_q ? sent_ack_read : '0;
    end
    if (acked_write && (acked_write_flow == ack_flow)) begin
      ack_acked = acked_write_entry;
    end else if (acked_last && (acked_last_flow == ack_flow)) begin
      ack_acked = acked_last_entry;
    end else begin
      ack_acked = ack_acked_known_q ? acked_ack_read : '0;
    end

    acked_next = ack_acked;
    count_underflow = 1'b0;
    unique case (ack_mode)
      MODE_OPEN: begin
        count_underflow = (ack_sent.open == ack_acked.open);
        acked_next.open = ack_acked.open + 1'b1;
      end
      MODE_ORDERED: begin
        count_underflow = (ack_sent.ordered == ack_acked.ordered);
        acked_next.ordered = ack_acked.ordered + 1'b1;
      end
      MODE_RESERVED: begin
        count_underflow = (ack_sent.reserved == ack_acked.reserved);
        acked_next.reserved = ack_acked.reserved + 1'b1;
      end
      default: count_underflow = 1'b1;
    endcase
    count_underflow = count_underflow && ack_valid && ack_sequenced && !ack_fenced;
  end

  // A write decided before a flow reset is dropped at the reset, together with its
  // forwarding, so the flow reads as reset from the next cycle on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_valid <= 1'b0;
      send_write <= 1'b0;
      send_last <= 1'b0;
      send_last_write <= 1'b0;
      acked_write <= 1'b0;
      acked_last <= 1'b0;
      send_mode <= MODE_OPEN;
      send_last_mode <= MODE_OPEN;
    end else begin
      send_valid <= head_go;
      send_write <= head_go && !staged_reset;
      send_last <= send_valid;
      send_last_write <= send_write && !send_reset;
      acked_write <= ack_valid && ack_sequenced && !count_underflow && !ack_fenced
          && !ack_stage_reset;
      acked_last <= acked_write && !acked_reset;
      send_mode <= head_mode;
      send_last_mode <= send_mode;
    end
  end

  always_ff @(posedge clk) begin
    send_flow         <= head_flow;
    send_entry        <= send_next;
    send_last_flow    <= send_flow;
    send_last_entry   <= send_entry;
    acked_write_flow  <= ack_flow;
    acked_write_entry <= acked_next;
    acked_last_flow   <= acked_write_flow;
    acked_last_entry  <= acked_write_entry;
  end

  // reservations
  logic [NODES-1:0] reserved_last;

  // A reserved head was decided with the reservation free and reaches its destination many
  // cycles after it is sent, so a release that meets its table write, or comes in the cycle
  // after, is not its own. Such a release is unexpected and leaves the new reservation held.
  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      reserving[node] = send_valid && (send_mode == MODE_RESERVED)
          && (send_flow[FLOW_W-1:CLASS_W] == DEST_W'(node));
      reserved_last[node] = send_last && (send_last_mode == MODE_RESERVED)
          && (send_last_flow[FLOW_W-1:CLASS_W] == DEST_W'(node));
      release_unheld[node] = ack_valid && ack_release
          && (ack_flow[FLOW_W-1:CLASS_W] == DEST_W'(node))
          && (!reservation_held[node] || reserving[node] || reserved_last[node]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reservation_held <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        if (reserving[node]) begin
          reservation_held[node] <= 1'b1;
        end else if (ack_valid && ack_release && (ack_flow[FLOW_W-1:CLASS_W] == DEST_W'(node))
                     && !release_unheld[node]) begin
          reservation_held[node] <= 1'b0;
        end
      end
    end
  end

  // ecc reports of the words read last cycle that were used from RAM
  logic [3:0] found_corrected;
  logic [3:0] found_double;
  logic [3:0] found_lost;
  logic       head_sent_forwarded;
  logic       head_acked_forwarded;
  logic       ack_sent_forwarded;
  logic       ack_acked_forwarded;

  assign head_sent_forwarded = (send_write && (send_flow == head_flow))
      || (send_last_write && (send_last_flow == head_flow));
  assign head_acked_forwarded = (acked_write && (acked_write_flow == head_flow))
      || (acked_last && (acked_last_flow == head_flow));
  assign ack_sent_forwarded = (send_write && (send_flow == ack_flow))
      || (send_last_write && (send_last_flow == ack_flow));
  assign ack_acked_forwarded = (acked_write && (acked_write_flow == ack_flow))
      || (acked_last && (acked_last_flow == ack_flow));

  assign read_checked = {
    ack_valid && ack_sequenced && ack_acked_known_q && !ack_acked_forwarded,
    ack_valid && ack_sequenced && ack_sent_known_q && !ack_sent_forwarded,
    stage_fresh && head_acked_known_q && !head_acked_forwarded,
    stage_fresh && head_sent_known_q && !head_sent_forwarded
  };
  assign found_corrected = read_checked & read_corrected;
  assign found_double = read_checked & read_double;
  assign found_lost = read_checked & read_lost;

  // fences
  logic fence_head;
  logic fence_ack;

  assign head_lost  = found_lost[0] || found_lost[1];
  assign ack_lost   = found_lost[2] || found_lost[3];
  assign ack_fenced = fenced_q[ack_flow] || ack_lost;
  assign fence_head = head_lost && !fenced_q[head_flow];
  assign fence_ack  = ack_lost && !fenced_q[ack_flow];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced_q <= '0;
    end else begin
      if (head_lost) fenced_q[head_flow] <= 1'b1;
      if (ack_lost) fenced_q[ack_flow] <= 1'b1;
      if (fence_hit) fenced_q[reset_flow] <= 1'b1;
      if (reset_hit) fenced_q[reset_flow] <= 1'b0;
    end
  end

  // One start is reported per cycle. The start of an acknowledgement that meets the start of
  // a head waits a cycle, and a start that meets a waiting one takes its place.
  logic                start_waiting;
  logic [DETAIL_W-1:0] start_waiting_detail;
  logic [DETAIL_W-1:0] head_start_detail;
  logic [DETAIL_W-1:0] ack_start_detail;

  assign head_start_detail = DETAIL_W'({
    8'(head_dest), 4'(in_flit.hdr.cls), 1'b1, found_lost[0] ? TABLE_SENT : TABLE_ACKED
  });
  assign ack_start_detail = DETAIL_W'({
    8'(ack_flow[FLOW_W-1:CLASS_W]),
    4'(ack_flow[CLASS_W-1:0]),
    1'b1,
    found_lost[2] ? TABLE_SENT : TABLE_ACKED
  });

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_waiting <= 1'b0;
      start_waiting_detail <= '0;
    end else begin
      start_waiting <= start_waiting ? (fence_head || fence_ack) : (fence_head && fence_ack);
      if (start_waiting && fence_head) begin
        start_waiting_detail <= head_start_detail;
      end else if (fence_ack) begin
        start_waiting_detail <= ack_start_detail;
      end
    end
  end

  // packets sent to each destination and not yet acknowledged
  logic [ NODES-1:0][IN_FLIGHT_W-1:0] in_flight;
  logic [ NODES-1:0]                  in_flight_zero;
  logic [ NODES-1:0]                  in_flight_rise;
  logic [ NODES-1:0]                  in_flight_fall;
  logic                               settle_valid;
  logic [DEST_W-1:0]                  settle_dest;
  logic                               settle_last;
  logic [DEST_W-1:0]                  settle_last_dest;

  // A flow reset while packets to its destination are in flight is owed their
  // acknowledgements, which meet counts of 0 and still settle a packet. The debt is cleared
  // once the destination drains, where a send of the last two cycles is not yet counted.
  logic [ FLOWS-1:0]                  reset_owed;
  logic [ NODES-1:0]                  dest_settled;

  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      dest_settled[node] = in_flight_zero[node]
          && !(send_valid && (send_flow[FLOW_W-1:CLASS_W] == DEST_W'(node)))
          && !(send_last && (send_last_flow[FLOW_W-1:CLASS_W] == DEST_W'(node)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_owed <= '0;
    end else begin
      for (int flow = 0; flow < FLOWS; flow ++) begin
        if (reset_hit && (reset_flow == FLOW_W'(flow))) begin
          reset_owed[flow] <= 1'b1;
        end else if (dest_settled[flow>>CLASS_W]) begin
          reset_owed[flow] <= 1'b0;
        end
      end
    end
  end

  // An acknowledgement counts once it has been checked, so an unexpected one is left out
  // unless its flow is owed one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_valid <= 1'b0;
      settle_last  <= 1'b0;
    end else begin
      settle_valid <= ack_valid && ack_sequenced && (!count_underflow || reset_owed[ack_flow]);
      settle_last  <= settle_valid;
    end
    settle_dest      <= ack_flow[FLOW_W-1:CLASS_W];
    settle_last_dest <= settle_dest;
  end

  // The counts take each send and acknowledgement a cycle late, from the registers of the
  // cycle before, so their zero flags are the drain status without a register of their own.
  // A count at zero never falls.
  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      in_flight_zero[node] = (in_flight[node] == '0);
      in_flight_rise[node] = send_last && (send_last_flow[FLOW_W-1:CLASS_W] == DEST_W'(node));
      in_flight_fall[node] = settle_last && (settle_last_dest == DEST_W'(node))
          && !in_flight_zero[node];
    end
  end

  // a count that is sent to and settled in one cycle holds
  logic [NODES-1:0] in_flight_up_go;
  logic [NODES-1:0] in_flight_down_go;
  logic [NODES-1:0] in_flight_hold;

  always_comb begin
    for (int node = 0; node < NODES; node++) begin
      in_flight_up_go[node]   = rst_n && in_flight_rise[node] && !in_flight_fall[node];
      in_flight_down_go[node] = rst_n && in_flight_fall[node] && !in_flight_rise[node];
      in_flight_hold[node]    = rst_n && (in_flight_rise[node] == in_flight_fall[node]);
    end
  end

  phk_admit_drain #(
      .NODES(NODES),
      .WIDTH(IN_FLIGHT_W)
  ) u_drain (
      .clk  (clk),
      .up   (in_flight_up_go),
      .down (in_flight_down_go),
      .hold (in_flight_hold),
      .count(in_flight)
  );

  // destinations beyond the mesh read 0
  always_comb begin
    drained = '0;
    drained[NODES-1:0] = in_flight_zero;
  end

  // statistics and errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.inc <= '0;
      stat.err <= '0;
      stat.err_seen <= '0;
    end else begin
      stat.inc <= '0;
      stat.inc[CNT_ADMIT_WAITS] <= INC_W'(stage_valid && !in_packet && in_head && head_wait
                                          && !waited && !head_fenced);
      stat.inc[CNT_RX_DROPS] <= INC_W'(drop_go);
      stat.inc[CNT_OPEN_SENT] <= INC_W'(head_go && (head_mode == MODE_OPEN));
      stat.inc[CNT_ORDERED_SENT] <= INC_W'(head_go && (head_mode == MODE_ORDERED));
      stat.inc[CNT_RESERVED_SENT] <= INC_W'(head_go && (head_mode == MODE_RESERVED));

      stat.inc[CNT_ECC_CORRECTED] <= INC_W'($countones(found_corrected));
      stat.inc[CNT_ECC_UNCORRECTED] <= INC_W'($countones(found_double));

      stat.err <= '0;
      stat.err_seen <= '0;
      stat.err_seen[ERR_ECC_SINGLE] <= (found_corrected != '0);
      stat.err_seen[ERR_ECC_DOUBLE] <= (found_double != '0);
      stat.err_seen[ERR_PROTOCOL] <= count_underflow || (release_unheld != '0);
      stat.err_seen[ERR_FLOW_FENCED] <= start_waiting || fence_head || fence_ack || drop_go;

      // A fence event goes ahead of the ecc kinds of its cycle, so that the event names the
      // flow.
      if (start_waiting || fence_head || fence_ack) begin
        stat.err.valid <= 1'b1;
        stat.err.kind  <= ERR_FLOW_FENCED;
        if (start_waiting) begin
          stat.err.detail <= start_waiting_detail;
        end else if (fence_head) begin
          stat.err.detail <= head_start_detail;
        end else begin
          stat.err.detail <= ack_start_detail;
        end
      end else if (drop_go) begin
        stat.err.valid  <= 1'b1;
        stat.err.kind   <= ERR_FLOW_FENCED;
        stat.err.detail <= DETAIL_W'({8'(head_dest), 4'(in_flit.hdr.cls), 4'(0)});
      end else if (found_corrected != '0) begin
        stat.err.valid <= 1'b1;
        stat.err.kind <= ERR_ECC_SINGLE;
        stat.err.detail <= DETAIL_W'({
          ECC_PLACE_TABLE, (found_corrected[0] || found_corrected[2]) ? TABLE_SENT : TABLE_ACKED
        });
      end else if (found_double != '0) begin
        stat.err.valid <= 1'b1;
        stat.err.kind <= ERR_ECC_DOUBLE;
        stat.err.detail <= DETAIL_W'({
          ECC_PLACE_TABLE, (found_double[0] || found_double[2]) ? TABLE_SENT : TABLE_ACKED
        });
      end else if (count_underflow || (release_unheld != '0)) begin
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
