module phk_input_unit
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS),
    localparam int unsigned PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1),
    localparam int unsigned WORDS      = VCS * DEPTH,
    localparam int unsigned ADDR_W     = $clog2(WORDS),
    localparam int unsigned AHEAD      = 3,
    localparam int unsigned HELD_W     = $clog2(AHEAD + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                    [TIME_W-1:0] now,
          phk_link_if.rx                        in_link,
          phk_router_front_if.unit              front,
          phk_router_grant_if.unit              grant,
          phk_router_read_if.unit               read,
          phk_router_ecc_if.unit                ecc
);

  if ((1 << PTR_W) != DEPTH) begin : gen_depth_check
    $error("phk_input_unit needs a power-of-two DEPTH of at least two");
  end

  function automatic logic [VC_INDEX_W-1:0] output_vc(logic [VC_INDEX_W-1:0] vc, logic escape_kind);
    return (vc & ~VC_INDEX_W'(1)) | VC_INDEX_W'(escape_kind);
  endfunction

  localparam logic [EPOCH_W-1:0] AGE_BAND_START = '1 << AGE_BAND_W;
  localparam logic [EPOCH_W-1:0] AGE_HIGH = EPOCH_W'(1 << (AGE_W - 1));

  typedef struct packed {
    side_t              side;
    logic               arrived_top;
    logic               arrived_high;
    logic [EPOCH_W-1:0] birth;
  } entry_t;

  ctrl_t                                                    ctrl_in;
  ctrl_t                                                    ctrl_stored;
  header_t                                                  header_in;
  ctrl_code_t                                               ctrl_code;
  header_code_t                                             header_code;
  payload_code_t                                            payload_fixed;
  stored_flit_t                                             write_flit;
  logic                                                     ctrl_corrected;
  logic                                                     ctrl_repaired;
  logic                                                     ctrl_failed;
  logic                                                     header_corrected;
  logic                                                     header_repaired;
  logic                                                     header_failed;
  logic                                                     payload_single;
  logic                                                     payload_double;
  logic                                                     arrival_head;
  ctrl_t                                                    raw_ctrl;
  header_t                                                  raw_header;
  ctrl_code_t                                               ctrl_expected;
  header_code_t                                             header_expected;
  logic                                                     bypass_clean;
  entry_t                                                   arrival_entry;
  side_code_t                                               arrival_side_code;
  side_word_t                                               side_write_word;
  logic          [   EPOCH_W-1:0]                           epoch_next;
  logic          [   EPOCH_W-1:0]                           arrival_elapsed;
  logic          [   EPOCH_W-1:0]                           side_elapsed;
  logic          [   EPOCH_W-1:0]                           side_count;
  logic                                                     side_stepped;
  logic                                                     side_left_top;
  logic                                                     epoch_tick;
  ctrl_code_t                                               unused_ctrl_code;
  header_code_t                                             unused_header_code;
  logic                                                     unused_ctrl_corrected;
  logic                                                     unused_header_corrected;
  logic          [ PAYLOAD_W-1:0]                           unused_payload_data;

  logic          [       VCS-1:0][  PTR_W-1:0]              write_ptr;
  logic          [       VCS-1:0][  PTR_W-1:0]              read_ptr;
  logic          [       VCS-1:0][COUNT_W-1:0]              fill;
  logic          [       VCS-1:0][EPOCH_W-1:0]              elapsed_q;
  logic          [       VCS-1:0]                           arrive;
  logic          [       VCS-1:0]                           buffered;
  logic          [       VCS-1:0]                           sent;
  logic          [       VCS-1:0]                           refill;
  logic          [       VCS-1:0]                           front_top;
  logic          [       VCS-1:0]                           packet_top;
  logic          [       VCS-1:0][EPOCH_W-1:0]              elapsed_next;

  // Side fields of the oldest unsent flits of every vc, front first. Every flit held in
  // the registers keeps its age as a count that stops at the top level instead of a
  // birth, so its level cannot wrap however long the flits in front of it wait.
  side_t         [       VCS-1:0][  AHEAD-1:0]              side_q;
  side_t         [       VCS-1:0][  AHEAD-1:0]              side_next;
  logic          [       VCS-1:0][  AHEAD-1:1][EPOCH_W-1:0] count_q;
  logic          [       VCS-1:0][  AHEAD-1:1][EPOCH_W-1:0] count_next;
  logic          [       VCS-1:0][ HELD_W-1:0]              held_q;
  logic          [       VCS-1:0][ HELD_W-1:0]              held_next;

  // side RAM read and its data a cycle later
  logic                                                     side_read;
  logic          [    ADDR_W-1:0]                           side_read_addr;
  logic                                                     side_forward;
  side_word_t                                               side_read_word;
  logic                                                     side_valid_q;
  logic                                                     side_late_q;
  logic          [VC_INDEX_W-1:0]                           side_vc_q;
  logic                                                     side_forward_q;
  entry_t                                                   side_forward_entry_q;
  logic                                                     side_corrected_raw;
  logic                                                     side_repaired_raw;
  logic                                                     side_failed_raw;
  logic                                                     side_report;
  entry_t                                                   side_entry;
  side_t                                                    side_data;
  side_code_t                                               unused_side_code;
  logic                                                     unused_side_corrected;

  logic                                                     first_pending_q;
  logic          [    ADDR_W-1:0]                           first_addr_q;
  logic          [    PORT_W-1:0]                           first_port_q;
  logic          [VC_INDEX_W-1:0]                           first_out_vc_q;
  logic          [VC_INDEX_W-1:0]                           first_vc_q;
  logic                                                     first_head_q;
  logic                                                     first_top_q;
  logic                                                     first_refill_q;
  logic          [    ADDR_W-1:0]                           read_addr;
  logic                                                     read_refill;

  // arriving flit decode, where a single error in the copy that is not used still counts
  phk_dual_select #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_select (
      .code_a       (in_link.flit.ctrl_a),
      .code_b       (in_link.flit.ctrl_b),
      .data         (ctrl_in),
      .code_fixed   (unused_ctrl_code),
      .corrected    (unused_ctrl_corrected),
      .corrected_any(ctrl_corrected),
      .repaired     (ctrl_repaired),
      .failed       (ctrl_failed)
  );

  phk_dual_select #(
      .DATA_BITS(HEADER_W)
  ) u_header_select (
      .code_a       (in_link.flit.hdr_a),
      .code_b       (in_link.flit.hdr_b),
      .data         (header_in),
      .code_fixed   (unused_header_code),
      .corrected    (unused_header_corrected),
      .corrected_any(header_corrected),
      .repaired     (header_repaired),
      .failed       (header_failed)
  );

  phk_secded_dec #(
      .DATA_BITS(PAYLOAD_W)
  ) u_payload_dec (
      .code      (in_link.flit.payload),
      .data      (unused_payload_data),
      .code_fixed(payload_fixed),
      .single_err(payload_single),
      .double_err(payload_double)
  );

  assign ecc.arrival_vc = in_link.vc[VC_INDEX_W-1:0];
  // Requests straight from the link read copy a as it arrives and only when its check
  // bits match, so correction stays off the allocation path. A flit with any error in
  // copy a requests a cycle later from the corrected side fields.
  assign raw_ctrl   = in_link.flit.ctrl_a[CTRL_W-1:0];
  assign raw_header = in_link.flit.hdr_a[HEADER_W-1:0];

  phk_secded_enc #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_check (
      .data(raw_ctrl),
      .code(ctrl_expected)
  );

  phk_secded_enc #(
      .DATA_BITS(HEADER_W)
  ) u_header_check (
      .data(raw_header),
      .code(header_expected)
  );

  assign bypass_clean = (ctrl_expected == in_link.flit.ctrl_a) &&
      (!raw_ctrl.ftype[0] || (header_expected == in_link.flit.hdr_a));

  assign arrival_head = ctrl_in.ftype[0];
  assign epoch_next = time_epoch(now + 1'b1);
  assign epoch_tick = now[AGE_SHIFT-1:0] == '1;
  assign arrival_elapsed = stored_elapsed(epoch_next, in_link.flit.birth,
                                          arrival_entry.arrived_top, arrival_entry.arrived_high);

  // a double payload error or an unreadable header poisons the flit, so both
  // ctrl copies are re-encoded before the write
  always_comb begin
    ctrl_stored = ctrl_in;
    ctrl_stored.poison = ctrl_in.poison || payload_double || ctrl_failed ||
        (arrival_head && header_failed);
  end

  phk_secded_enc #(
      .DATA_BITS(CTRL_W)
  ) u_ctrl_enc (
      .data(ctrl_stored),
      .code(ctrl_code)
  );

  phk_secded_enc #(
      .DATA_BITS(HEADER_W)
  ) u_header_enc (
      .data(header_in),
      .code(header_code)
  );

  always_comb begin
    write_flit.ctrl_a  = ctrl_code;
    write_flit.ctrl_b  = ctrl_code;
    write_flit.hdr_a   = arrival_head ? header_code : '0;
    write_flit.hdr_b   = arrival_head ? header_code : '0;
    write_flit.birth   = in_link.flit.birth;
    write_flit.payload = payload_fixed;
  end

  assign ecc.arrival_corrected = in_link.valid &&
      (payload_single || ctrl_corrected || (arrival_head && header_corrected));
  // The payload of a poisoned flit keeps its bad check bits on every hop, so a double error
  // in it was counted where it was first found and is not counted again here.
  assign ecc.arrival_uncorrected = in_link.valid &&
      ((payload_double && !ctrl_in.poison) || ctrl_failed || (arrival_head && header_failed));
  assign ecc.arrival_repaired = in_link.valid &&
      (ctrl_repaired || (arrival_head && header_repaired));

  // side fields of the arriving flit, corrected
  always_comb begin
    arrival_entry.side.ftype = ctrl_in.ftype;
    arrival_entry.side.ordered = arrival_head && (header_in.mode == MODE_ORDERED);
    arrival_entry.side.route = arrival_head ? header_in.route : '0;
    arrival_entry.arrived_top = in_link.flit.level == AGE_W'(AGE_TOP);
    arrival_entry.arrived_high = in_link.flit.level[AGE_W-1];
    arrival_entry.birth = in_link.flit.birth;
  end

  phk_secded_enc #(
      .DATA_BITS(SIDE_W)
  ) u_side_enc (
      .data(arrival_entry.side),
      .code(arrival_side_code)
  );

  assign side_write_word = '{
          arrived_top: arrival_entry.arrived_top,
          arrived_high: arrival_entry.arrived_high,
          side_a: arrival_side_code,
          side_b: arrival_side_code,
          counted: ecc.arrival_corrected || ecc.arrival_uncorrected || ecc.arrival_repaired,
          birth: in_link.flit.birth
      };

  // vc fronts, straight from the link when the vc is empty
  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      arrive[vc] = in_link.valid && (ecc.arrival_vc == VC_INDEX_W'(vc));
      buffered[vc] = fill[vc] != '0;
      // An empty vc keeps its count at the top only while it waits for the rest of a
      // packet that left at the top level, so the count also serves as the packet flag.
      packet_top[vc] = front.active[vc] && (elapsed_q[vc] == AGE_TOP);
      front.valid[vc] = buffered[vc] || (arrive[vc] && bypass_clean);
      if (buffered[vc]) begin
        front.head[vc] = side_q[vc][0].ftype[0];
        front.tail[vc] = side_q[vc][0].ftype[1];
        front.route[vc] = side_q[vc][0].route;
        front.ordered[vc] = side_q[vc][0].ordered;
        front.level[vc] = elapsed_level(elapsed_q[vc]);
      end else begin
        front.head[vc] = raw_ctrl.ftype[0];
        front.tail[vc] = raw_ctrl.ftype[1];
        front.route[vc] = raw_header.route;
        front.ordered[vc] = raw_header.mode == MODE_ORDERED;
        front.level[vc] = packet_top[vc] ? AGE_W'(AGE_TOP) : in_link.flit.level;
      end
      front_top[vc] = front.level[vc] == AGE_W'(AGE_TOP);
      sent[vc] = (grant.first_valid && (grant.first_vc == VC_INDEX_W'(vc))) ||
          (grant.second_valid && (grant.second_vc == VC_INDEX_W'(vc)));
      // the flit three places behind a granted one is held only in the side RAM
      refill[vc] = (fill[vc] > COUNT_W'(AHEAD)) || ((fill[vc] == COUNT_W'(AHEAD)) && arrive[vc]);
    end
  end

  // Side registers move up on a grant, then take the side RAM data and the arriving
  // flit in that order. Only flits with fewer than AHEAD unsent flits in front of them
  // at the start of the cycle go into the registers, because every flit further back
  // gets its own side RAM read when the flit AHEAD places in front of it is granted.
  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      logic data_here;
      logic arrival_here;
      logic moved;
      logic [HELD_W-1:0] kept;
      logic [HELD_W-1:0] arrival_place;
      logic [EPOCH_W-1:0] move_elapsed;
      logic [AHEAD-1:1][EPOCH_W-1:0] count_step;
      data_here = side_valid_q && (side_vc_q == VC_INDEX_W'(vc));
      arrival_here = arrive[vc] && (fill[vc] < COUNT_W'(AHEAD)) && !(sent[vc] && !buffered[vc]);
      moved = sent[vc] && buffered[vc];
      kept = moved ? held_q[vc] - 1'b1 : held_q[vc];
      arrival_place = kept + HELD_W'(data_here);

      for (int place = 1; place < AHEAD; place++) begin
        count_step[place] = epoch_tick ? elapsed_step(count_q[vc][place]) : count_q[vc][place];
      end

      side_next[vc] = side_q[vc];
      count_next[vc] = count_step;
      if (moved) begin
        for (int place = 0; place < AHEAD - 1; place++) begin
          side_next[vc][place] = side_q[vc][place+1];
        end
        for (int place = 1; place < AHEAD - 1; place++) begin
          count_next[vc][place] = count_step[place+1];
        end
      end
      if (data_here) begin
        side_next[vc][kept] = side_entry.side;
      end
      if (arrival_here) begin
        side_next[vc][arrival_place] = arrival_entry.side;
      end
      for (int place = 1; place < AHEAD; place++) begin
        if (data_here && (kept == HELD_W'(place))) begin
          count_next[vc][place] = side_elapsed;
        end
        if (arrival_here && (arrival_place == HELD_W'(place))) begin
          count_next[vc][place] = arrival_elapsed;
        end
      end
      held_next[vc] = arrival_place + HELD_W'(arrival_here);

      // front age one cycle ahead, from whichever flit is at the front next
      if (held_q[vc] > HELD_W'(1)) begin
        move_elapsed = count_step[1];
      end else if (data_here) begin
        move_elapsed = side_elapsed;
      end else begin
        move_elapsed = arrival_elapsed;
      end
      // The rest of a packet whose flit left at the top level stays at the top. Where no
      // flit comes next the count is cleared, so that a stale link birth is never taken
      // for a held packet.
      if (sent[vc] && front_top[vc] && !front.tail[vc]) begin
        elapsed_next[vc] = AGE_TOP;
      end else if (moved && (held_q[vc] > HELD_W'(1) || data_here || arrive[vc])) begin
        elapsed_next[vc] = move_elapsed;
      end else if (buffered[vc] && !moved) begin
        elapsed_next[vc] = epoch_tick ? elapsed_step(elapsed_q[vc]) : elapsed_q[vc];
      end else if (!buffered[vc] && packet_top[vc] && !sent[vc]) begin
        elapsed_next[vc] = AGE_TOP;
      end else if (!buffered[vc] && arrive[vc] && !sent[vc]) begin
        elapsed_next[vc] = arrival_elapsed;
      end else begin
        elapsed_next[vc] = '0;
      end
    end
  end

  // per vc pointers and packet state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      fill <= '0;
      elapsed_q <= '0;
      held_q <= '0;
      front.active <= '0;
      front.alloc_port <= '0;
      front.alloc_escape <= '0;
    end else begin
      elapsed_q <= elapsed_next;
      held_q <= held_next;
      for (int vc = 0; vc < VCS; vc++) begin
        if (arrive[vc]) begin
          write_ptr[vc] <= write_ptr[vc] + 1'b1;
        end
        if (sent[vc]) begin
          read_ptr[vc] <= read_ptr[vc] + 1'b1;
        end
        fill[vc] <= fill[vc] + COUNT_W'(arrive[vc]) - COUNT_W'(sent[vc]);

        if (sent[vc]) begin
          if (front.head[vc]) begin
            front.active[vc] <= !front.tail[vc];
            front.alloc_port[vc] <= grant.second_valid &&
                (grant.second_vc == VC_INDEX_W'(vc)) ? grant.second_port : grant.first_port;
            front.alloc_escape[vc] <= grant.second_valid &&
                (grant.second_vc == VC_INDEX_W'(vc)) ? grant.second_escape : grant.first_escape;
          end else if (front.tail[vc]) begin
            front.active[vc] <= 1'b0;
          end
        end
      end
    end
  end

  // entries beyond held_q are don't-care, so the side registers need no reset
  always_ff @(posedge clk) begin
    side_q  <= side_next;
    count_q <= count_next;
  end

  // buffer and side RAM read: the second iteration reads at once, the first one a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending_q <= 1'b0;
    end else begin
      first_pending_q <= grant.first_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant.first_valid) begin
      first_addr_q <= {grant.first_vc, read_ptr[grant.first_vc]};
      first_port_q <= grant.first_port;
      first_out_vc_q <= output_vc(grant.first_vc, grant.first_escape);
      first_vc_q <= grant.first_vc;
      first_head_q <= front.head[grant.first_vc];
      first_top_q <= front_top[grant.first_vc];
      first_refill_q <= refill[grant.first_vc];
    end
  end

  always_comb begin
    read.valid = grant.second_valid || first_pending_q;
    if (grant.second_valid) begin
      read_addr = {grant.second_vc, read_ptr[grant.second_vc]};
      read.port = grant.second_port;
      read.out_vc = output_vc(grant.second_vc, grant.second_escape);
      read.vc = grant.second_vc;
      read.head = front.head[grant.second_vc];
      read.top = front_top[grant.second_vc];
      read_refill = refill[grant.second_vc];
    end else begin
      read_addr = first_addr_q;
      read.port = first_port_q;
      read.out_vc = first_out_vc_q;
      read.vc = first_vc_q;
      read.head = first_head_q;
      read.top = first_top_q;
      read_refill = first_refill_q;
    end
  end

  phk_ram_1r1w #(
      .WIDTH(STORED_FLIT_W),
      .DEPTH(WORDS)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (in_link.valid),
      .wr_addr({ecc.arrival_vc, write_ptr[ecc.arrival_vc]}),
      .wr_data(write_flit),
      .rd_en  (read.valid),
      .rd_addr(read_addr),
      .rd_data(read.flit)
  );

  // side RAM read for the flit AHEAD places behind the one read from the buffer
  assign side_read = read.valid && read_refill;
  assign side_read_addr = {read.vc, read_addr[PTR_W-1:0] + PTR_W'(AHEAD)};
  // the RAM returns the old word when the read meets the write of the same cycle
  assign side_forward = in_link.valid &&
      (side_read_addr == {ecc.arrival_vc, write_ptr[ecc.arrival_vc]});

  phk_ram_1r1w #(
      .WIDTH(SIDE_WORD_W),
      .DEPTH(WORDS)
  ) u_side (
      .clk    (clk),
      .wr_en  (in_link.valid),
      .wr_addr({ecc.arrival_vc, write_ptr[ecc.arrival_vc]}),
      .wr_data(side_write_word),
      .rd_en  (side_read),
      .rd_addr(side_read_addr),
      .rd_data(side_read_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_valid_q <= 1'b0;
    end else begin
      side_valid_q <= side_read;
    end
  end

  always_ff @(posedge clk) begin
    if (side_read) begin
      side_late_q <= !grant.second_valid;
      side_vc_q <= read.vc;
      side_forward_q <= side_forward;
      side_forward_entry_q <= arrival_entry;
    end
  end

  // a single error in either copy counts, as it would in the flit
  phk_dual_select #(
      .DATA_BITS(SIDE_W)
  ) u_side_select (
      .code_a       (side_read_word.side_a),
      .code_b       (side_read_word.side_b),
      .data         (side_data),
      .code_fixed   (unused_side_code),
      .corrected    (unused_side_corrected),
      .corrected_any(side_corrected_raw),
      .repaired     (side_repaired_raw),
      .failed       (side_failed_raw)
  );

  always_comb begin
    if (side_forward_q) begin
      side_entry = side_forward_entry_q;
    end else begin
      side_entry.side = side_data;
      side_entry.arrived_top = side_read_word.arrived_top;
      side_entry.arrived_high = side_read_word.arrived_high;
      side_entry.birth = side_read_word.birth;
    end
  end

  // ages for the next cycle of a flit entering the registers from the RAM or the link
  assign side_count = stored_elapsed(epoch_next, side_entry.birth, side_entry.arrived_top,
                                     side_entry.arrived_high);

  // The flit became two places behind its front one cycle before the data of a second
  // iteration read, and two before that of a first iteration read. Its count is owed from
  // that cycle, so a count that left the top level at an epoch step since then is put back.
  assign side_stepped = epoch_tick || (side_late_q && (now[AGE_SHIFT-1:0] == '0));
  assign side_left_top = side_stepped && ((side_count == AGE_BAND_START) ||
      (side_entry.arrived_high && (side_count == AGE_HIGH)));
  assign side_elapsed = side_left_top ? AGE_TOP : side_count;

  // a side RAM error is reported once per flit, and not at all after an arrival error
  assign side_report = side_valid_q && !side_forward_q && !side_read_word.counted;
  assign ecc.side_corrected = side_report && side_corrected_raw;
  assign ecc.side_uncorrected = side_report && side_failed_raw;
  assign ecc.side_repaired = side_report && side_repaired_raw;
  assign ecc.side_vc = side_vc_q;

  // one credit back per flit read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_link.credit_valid <= 1'b0;
      in_link.credit_vc <= '0;
    end else begin
      in_link.credit_valid <= read.valid;
      in_link.credit_vc <= VC_W'(read.vc);
    end
  end

endmodule
