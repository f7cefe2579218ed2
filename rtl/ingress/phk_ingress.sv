module phk_ingress
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X = 4,
    parameter  int unsigned MESH_Y = 4,
    localparam int unsigned NODES  = MESH_X * MESH_Y
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic             [NODE_W-1:0] node_id,
    // the configuration is shared by all units, and the ingress reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             [TIME_W-1:0] now,
          phk_axis_if.slave              s_axis,
          phk_inject_if.tx               inject,
          phk_stat_if.unit               stat
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned INDEX_W = LEN_W;
  localparam int unsigned OFFSET_W = $clog2(KEEP_W);

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_PASS,
    FRAME_DISCARD
  } frame_state_e;

  frame_state_e                      state;
  s_tuser_t                          user;
  logic                              beat;
  logic                              first;

  // open frame
  logic          [      INDEX_W-1:0] beat_index;
  logic          [      INDEX_W-1:0] last_index;
  logic          [       KEEP_W-1:0] keep_last;
  logic          [       TIME_W-1:0] frame_birth;
  logic          [        GAP_W-1:0] gap_count;
  logic          [        GAP_W-1:0] gap_limit;

  // birth of a first beat held by back-pressure
  logic                              presented;
  logic          [       TIME_W-1:0] presented_time;

  // first beat decode
  logic          [      INDEX_W-1:0] first_last_index;
  logic          [       KEEP_W-1:0] first_keep_last;
  logic          [     OFFSET_W-1:0] first_remainder;
  logic                              own_disabled;
  logic                              dest_range_bad;
  logic                              dest_disabled;
  logic                              class_bad;
  logic                              length_bad;
  logic                              head_error;
  logic                              first_error;
  err_kind_e                         first_kind;
  logic          [     DETAIL_W-1:0] first_detail;
  logic          [NUM_ERR_KINDS-1:0] first_seen;

  // per-beat checks
  logic          [      INDEX_W-1:0] index_now;
  logic          [      INDEX_W-1:0] last_index_now;
  logic          [       KEEP_W-1:0] keep_last_now;
  logic                              at_last;
  logic                              short_frame;
  logic                              long_frame;
  logic                              keep_hole;
  logic                              body_error;
  err_kind_e                         body_kind;
  logic          [NUM_ERR_KINDS-1:0] body_seen;
  logic                              gap_error;

  // queue side
  logic                              ready_allow;
  logic                              queue_push;
  logic                              queue_push_head;
  logic                              queue_rollback;
  logic                              queue_head_hidden;
  logic          [QUEUE_COUNT_W-1:0] queue_count_next;
  logic                              queue_space;
  inject_flit_t                      push_flit;
  payload_t                          push_payload;
  payload_code_t                     push_code;
  logic                              tail_push;
  logic                              tail_pending;
  logic                              tail_pending_next;
  logic                              gap_tail;

  // outcome of this cycle
  logic                              drop;
  logic                              error_event;
  err_kind_e                         error_kind;
  logic          [     DETAIL_W-1:0] error_detail;
  logic          [NUM_ERR_KINDS-1:0] error_seen;
  logic                              inject_fire;

  assign user = s_tuser_t'(s_axis.tuser);
  assign beat = s_axis.tvalid && s_axis.tready;
  assign first = (state == FRAME_IDLE);

  // reset gates the ready flop directly, so the slave takes a beat in the first cycle after reset
  assign s_axis.tready = rst_n && ready_allow;

  // head checks
  assign own_disabled = !cfg.port_enable[node_id];
  assign dest_range_bad = (user.dest >= TUSER_DEST_W'(NODES));
  assign dest_disabled = !cfg.port_enable[user.dest[NODE_W-1:0]];
  assign class_bad = (user.cls >= TUSER_CLASS_W'(NUM_CLASSES));
  assign length_bad = (user.length == '0) || (user.length > BYTE_LEN_W'(MAX_FRAME_BYTES));
  assign head_error = dest_range_bad || dest_disabled || class_bad || length_bad;

  // declared length in beats
  assign first_last_index = INDEX_W'((user.length - 1'b1) >> OFFSET_W);
  assign first_remainder = user.length[OFFSET_W-1:0];
  assign first_keep_last = (first_remainder == '0) ? '1 : ~({KEEP_W{1'b1}} << first_remainder);

  // body checks
  assign index_now = first ? '0 : beat_index;
  assign last_index_now = first ? first_last_index : last_index;
  assign keep_last_now = first ? first_keep_last : keep_last;
  assign at_last = (index_now == last_index_now);
  assign short_frame = s_axis.tlast && !at_last;
  assign long_frame = !s_axis.tlast && at_last;
  assign keep_hole = at_last ? (s_axis.tkeep != keep_last_now) : (s_axis.tkeep != '1);
  assign body_error = short_frame || long_frame || keep_hole;

  always_comb begin
    if (short_frame) body_kind = ERR_SHORT_FRAME;
    else if (long_frame) body_kind = ERR_LONG_FRAME;
    else body_kind = ERR_KEEP_HOLE;
  end

  always_comb begin
    body_seen = '0;
    body_seen[ERR_SHORT_FRAME] = short_frame;
    body_seen[ERR_LONG_FRAME] = long_frame;
    body_seen[ERR_KEEP_HOLE] = keep_hole;
  end

  // every check of the first beat competes, and the lowest kind number is reported, so a
  // disabled own port comes last
  assign first_error = head_error || body_error || own_disabled;

  always_comb begin
    if (dest_range_bad) first_kind = ERR_DEST_RANGE;
    else if (dest_disabled) first_kind = ERR_DEST_DISABLED;
    else if (class_bad) first_kind = ERR_CLASS_RANGE;
    else if (length_bad) first_kind = ERR_LEN_RANGE;
    else if (body_error) first_kind = body_kind;
    else first_kind = ERR_PORT_DISABLED;
  end

  // Every failing check of the first beat sets its kind. A destination out of range has no
  // enable bit, and a length out of range gives no beat count for the body checks.
  always_comb begin
    first_seen = length_bad ? '0 : body_seen;
    first_seen[ERR_DEST_RANGE] = dest_range_bad;
    first_seen[ERR_DEST_DISABLED] = dest_disabled && !dest_range_bad;
    first_seen[ERR_CLASS_RANGE] = class_bad;
    first_seen[ERR_LEN_RANGE] = length_bad;
    first_seen[ERR_PORT_DISABLED] = own_disabled;
  end

  always_comb begin
    case (first_kind)
      ERR_LEN_RANGE: first_detail = DETAIL_W'(user.length);
      ERR_SHORT_FRAME, ERR_LONG_FRAME, ERR_KEEP_HOLE: first_detail = '0;
      default: first_detail = DETAIL_W'({user.cls, user.dest});
    endcase
  end

  // gap check counts idle cycles of an open frame, whatever the ready state
  assign gap_error = (state == FRAME_PASS) && !s_axis.tvalid && (gap_count >= gap_limit);

  // frame decisions
  always_comb begin
    queue_push = 1'b0;
    queue_push_head = 1'b0;
    queue_rollback = 1'b0;
    gap_tail = 1'b0;
    drop = 1'b0;
    error_event = 1'b0;
    error_kind = ERR_PROTOCOL;
    error_detail = '0;
    error_seen = '0;
    push_flit = '0;

    if (beat && first) begin
      if (first_error) begin
        drop = 1'b1;
        error_event = 1'b1;
        error_kind = first_kind;
        error_detail = first_detail;
        error_seen = first_seen;
      end else begin
        queue_push = 1'b1;
        queue_push_head = 1'b1;
        push_flit.ctrl.ftype = s_axis.tlast ? FLIT_HEAD_TAIL : FLIT_HEAD;
        push_flit.hdr.dest = user.dest[NODE_W-1:0];
        push_flit.hdr.src = node_id;
        push_flit.hdr.cls = user.cls[CLASS_W-1:0];
        push_flit.hdr.len = first_last_index + 1'b1;
      end
    end else if (beat && (state == FRAME_PASS)) begin
      if (body_error) begin
        error_event  = 1'b1;
        error_kind   = body_kind;
        error_detail = DETAIL_W'(beat_index);
        error_seen   = body_seen;
      end
      if (body_error && queue_head_hidden) begin
        drop = 1'b1;
        queue_rollback = 1'b1;
      end else begin
        queue_push = 1'b1;
        push_flit.ctrl.ftype = (s_axis.tlast || body_error) ? FLIT_TAIL : FLIT_BODY;
        push_flit.ctrl.error = body_error;
      end
    end else if (gap_error) begin
      error_event  = 1'b1;
      error_kind   = ERR_GAP;
      error_detail = DETAIL_W'(beat_index);
      error_seen[ERR_GAP] = 1'b1;
      if (queue_head_hidden) begin
        drop = 1'b1;
        queue_rollback = 1'b1;
      end else begin
        gap_tail = 1'b1;
      end
    end

    if (first) begin
      push_flit.birth = presented ? presented_time : now;
    end else begin
      push_flit.birth = frame_birth;
    end

    // a gap closes the packet with a tail of its own, carrying no data bytes
    if (tail_push) begin
      push_flit.ctrl.ftype = FLIT_TAIL;
      push_flit.ctrl.error = 1'b1;
    end

    // the code is linear, so the zero word is the coded form of the gap tail's empty payload
    push_flit.payload = tail_push ? '0 : push_code;
  end

  // the gap tail waits for queue space, and the slave stays not ready meanwhile so it
  // never meets a beat push
  assign tail_push = (gap_tail || tail_pending) && queue_space;
  assign tail_pending_next = (gap_tail || tail_pending) && !tail_push;

  // payload coding
  assign push_payload.bytes = BYTES_W'($countones(s_axis.tkeep));
  assign push_payload.data = s_axis.tdata;

  phk_secded_enc #(
      .DATA_BITS(PAYLOAD_W)
  ) u_payload_enc (
      .data(push_payload),
      .code(push_code)
  );

  phk_ingress_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (queue_push || tail_push),
      .push_head  (queue_push_head),
      .push_flit  (push_flit),
      .rollback   (queue_rollback),
      .head_hidden(queue_head_hidden),
      .count_next (queue_count_next),
      .space      (queue_space),
      .out_valid  (inject.valid),
      .out_ready  (inject.ready),
      .out_flit   (inject.flit)
  );

  assign inject_fire = inject.valid && inject.ready;

  // frame state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FRAME_IDLE;
      tail_pending <= 1'b0;
      ready_allow <= 1'b1;
    end else begin
      if (beat) begin
        if (s_axis.tlast) begin
          state <= FRAME_IDLE;
        end else if ((first && first_error) || (state == FRAME_DISCARD) || body_error) begin
          state <= FRAME_DISCARD;
        end else begin
          state <= FRAME_PASS;
        end
      end else if (gap_error) begin
        state <= FRAME_DISCARD;
      end
      tail_pending <= tail_pending_next;
      ready_allow  <= (queue_count_next < QUEUE_COUNT_W'(QUEUE_DEPTH)) && !tail_pending_next;
    end
  end

  // open frame fields
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
      last_index <= '0;
      keep_last <= '0;
      frame_birth <= '0;
      gap_count <= '0;
      gap_limit <= '0;
      presented <= 1'b0;
      presented_time <= '0;
    end else begin
      if (beat && first) begin
        beat_index  <= INDEX_W'(1);
        last_index  <= first_last_index;
        keep_last   <= first_keep_last;
        frame_birth <= push_flit.birth;
        gap_limit   <= cfg.gap_limit;
      end else if (beat) begin
        beat_index <= beat_index + 1'b1;
      end

      if (s_axis.tvalid || (state != FRAME_PASS)) begin
        gap_count <= '0;
      end else if (gap_count != '1) begin
        gap_count <= gap_count + 1'b1;
      end

      if (first && s_axis.tvalid && !beat && !presented) begin
        presented <= 1'b1;
        presented_time <= now;
      end else if (beat) begin
        presented <= 1'b0;
      end
    end
  end

  // counters and error report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.inc <= '0;
      stat.err <= '0;
      stat.err_seen <= '0;
    end else begin
      stat.inc <= '0;
      stat.inc[CNT_RX_FLITS] <= INC_W'(inject_fire);
      stat.inc[CNT_RX_PACKETS] <= INC_W'(inject_fire && inject.flit.ctrl.ftype[0]);
      stat.inc[CNT_RX_ERROR_TAILS] <= INC_W'(inject_fire && inject.flit.ctrl.ftype[1] &&
                                             inject.flit.ctrl.error);
      stat.inc[CNT_RX_DROPS] <= INC_W'(drop);
      stat.err.valid <= error_event;
      stat.err.kind <= error_kind;
      stat.err.detail <= error_detail;
      stat.err_seen <= error_seen;
    end
  end

endmodule
