module phk_egress_output
  import phk_pkg::*;
  import phk_egress_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          port_enable,
    input  logic                           [ STALL_W-1:0] stall_limit,
           phk_egress_read_if.rx                          read,
           phk_egress_port_if.output_stage                port,
           phk_axis_if.master                             m_axis,
    output logic                                          tx_packet,
    output logic                                          tx_error_packet,
    output logic                           [         1:0] beat_dropped,
    output logic                                          stall_event,
    output logic                                          ecc_corrected,
    output logic                                          ecc_uncorrected,
    output logic                           [DETAIL_W-1:0] detail,
    output logic                           [DETAIL_W-1:0] drop_detail
);

  localparam int unsigned BEAT_W = $bits(beat_t);
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 1);

  // store read return
  logic pending_q;
  logic pending_last_q;
  logic pending_error_q;
  logic [NODE_W-1:0] pending_src_q;
  logic [CLASS_W-1:0] pending_cls_q;
  logic ecc_sticky_q;
  payload_t read_payload;
  payload_code_t read_fixed_unused;
  logic read_single;
  logic read_double;
  beat_t read_beat;
  logic push;

  // beat queue
  logic [BEAT_W-1:0] queue_data;
  beat_t queue_beat;
  logic queue_empty;
  logic queue_full_unused;
  logic [BEAT_COUNT_W-1:0] queue_count;
  logic queue_pop;

  // output register
  logic tvalid_q;
  beat_t out_q;
  logic closing_q;
  logic frame_open_q;
  logic [NODE_W-1:0] frame_src_q;
  logic [CLASS_W-1:0] frame_cls_q;
  logic transfer;
  logic load_beat;
  logic load_closing;
  beat_t bypass_q;

  // discard control
  logic discard_q;
  logic [STALL_W-1:0] stall_count_q;
  logic stalled;
  logic stall_hit;
  logic enabled;
  logic enter;
  logic leave;

  phk_secded_dec #(
      .DATA_BITS(PAYLOAD_W)
  ) u_store_dec (
      .code      (read.data),
      .data      (read_payload),
      .code_fixed(read_fixed_unused),
      .single_err(read_single),
      .double_err(read_double)
  );

  always_comb begin
    read_beat.data  = read_payload.data;
    read_beat.bytes = read_payload.bytes;
    read_beat.last  = pending_last_q;
    read_beat.error = pending_last_q && (pending_error_q || ecc_sticky_q || read_double);
    read_beat.src   = pending_src_q;
    read_beat.cls   = pending_cls_q;
  end

  assign push = pending_q && !discard_q;
  assign ecc_corrected = pending_q && read_single;
  assign ecc_uncorrected = pending_q && read_double;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      ecc_sticky_q <= 1'b0;
    end else begin
      pending_q <= read.valid;
      if (discard_q) begin
        ecc_sticky_q <= 1'b0;
      end else if (pending_q) begin
        ecc_sticky_q <= !pending_last_q && (ecc_sticky_q || read_double);
      end
    end
  end

  always_ff @(posedge clk) begin
    pending_last_q  <= read.last;
    pending_error_q <= read.error;
    pending_src_q   <= read.src;
    pending_cls_q   <= read.cls;
  end

  phk_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(BEAT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(read_beat),
      .pop      (queue_pop),
      .pop_data (queue_data),
      .empty    (queue_empty),
      .full     (queue_full_unused),
      .count    (queue_count)
  );

  assign queue_beat = queue_data;
  assign read.room = (BEAT_COUNT_W'(queue_count) + BEAT_COUNT_W'(pending_q)) <
      BEAT_COUNT_W'(BEAT_DEPTH);

  // in discard the queued beats belong to retired packets and are dropped
  assign transfer = tvalid_q && m_axis.tready;
  assign load_beat = !discard_q && !queue_empty && (!tvalid_q || m_axis.tready);
  assign load_closing = discard_q && frame_open_q && !tvalid_q;
  assign queue_pop = load_beat || (discard_q && !queue_empty);
  assign beat_dropped = 2'(discard_q && !queue_empty && queue_beat.last) +
      2'(pending_q && discard_q && pending_last_q);

  // a head on the link is kept while it is decided, and goes out from here past the store
  always_ff @(posedge clk) begin
    if (port.bypass_capture) bypass_q <= port.bypass_beat;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      closing_q <= 1'b0;
      frame_open_q <= 1'b0;
      frame_src_q <= '0;
      frame_cls_q <= '0;
    end else begin
      if (transfer) begin
        frame_open_q <= !out_q.last;
        frame_src_q  <= out_q.src;
        frame_cls_q  <= out_q.cls;
      end
      if (load_closing) begin
        tvalid_q  <= 1'b1;
        closing_q <= 1'b1;
      end else if (port.bypass_valid) begin
        tvalid_q  <= 1'b1;
        closing_q <= 1'b0;
      end else if (load_beat) begin
        tvalid_q  <= 1'b1;
        closing_q <= 1'b0;
      end else if (transfer) begin
        tvalid_q  <= 1'b0;
        closing_q <= 1'b0;
      end
    end
  end

  // A closing beat carries no bytes, only TLAST and the error flag of the cut frame. The
  // sideband fields are reset so TKEEP, TLAST and TUSER are known from reset, and the data
  // is not.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_q.bytes <= '0;
      out_q.last  <= 1'b0;
      out_q.error <= 1'b0;
      out_q.src   <= '0;
      out_q.cls   <= '0;
    end else if (load_closing) begin
      out_q.data  <= '0;
      out_q.bytes <= '0;
      out_q.last  <= 1'b1;
      out_q.error <= 1'b1;
      out_q.src   <= frame_src_q;
      out_q.cls   <= frame_cls_q;
    end else if (port.bypass_valid) begin
      out_q <= bypass_q;
    end else if (load_beat) begin
      out_q <= queue_beat;
    end
  end

  assign m_axis.tvalid = tvalid_q;
  assign m_axis.tdata = out_q.data;
  assign m_axis.tkeep = keep_for(out_q.bytes);
  assign m_axis.tlast = out_q.last;
  assign m_axis.tuser = {
    out_q.last && out_q.error, TUSER_CLASS_W'(out_q.cls), TUSER_DEST_W'(out_q.src)
  };

  assign port.flit = transfer && !closing_q;
  assign tx_packet = transfer && !closing_q && out_q.last;
  assign tx_error_packet = tx_packet && out_q.error;
  // a stall with no beat presented and no frame open interrupts no packet
  always_comb begin
    detail = '0;
    if (tvalid_q) begin
      detail = {8'(out_q.src), 4'(out_q.cls), 4'(0)};
    end else if (frame_open_q) begin
      detail = {8'(frame_src_q), 4'(frame_cls_q), 4'(0)};
    end
    if (discard_q && !queue_empty && queue_beat.last) begin
      drop_detail = {8'(queue_beat.src), 4'(queue_beat.cls), 4'(0)};
    end else begin
      drop_detail = {8'(pending_src_q), 4'(pending_cls_q), 4'(0)};
    end
  end

  // stall timeout and discard
  assign enabled = port_enable;
  assign stalled = tvalid_q && !m_axis.tready;
  assign stall_hit = stalled && (stall_limit != '0) && (stall_count_q >= stall_limit - 1'b1);
  assign enter = !discard_q && (stall_hit || !enabled);
  assign leave = discard_q && enabled && !tvalid_q && !frame_open_q && read.store_idle &&
      queue_empty && !pending_q;
  assign stall_event = enter && stall_hit;
  assign read.discard = discard_q;
  assign port.idle = !discard_q && read.store_idle && queue_empty && !pending_q && !tvalid_q &&
      !frame_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q <= 1'b0;
      stall_count_q <= '0;
    end else begin
      if (enter) begin
        discard_q <= 1'b1;
      end else if (leave) begin
        discard_q <= 1'b0;
      end
      stall_count_q <= (stalled && !discard_q) ? stall_count_q + 1'b1 : '0;
    end
  end

endmodule
