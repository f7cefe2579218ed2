module tb_ingress_env
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X  = 4,
    parameter  int unsigned MESH_Y  = 4,
    parameter  int unsigned NODE_ID = 6,
    localparam int unsigned NODES   = MESH_X * MESH_Y
) (
    output bit done
);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef enum int {
    FRAME_GOOD,
    FRAME_DEST_RANGE,
    FRAME_DEST_DISABLED,
    FRAME_CLASS_RANGE,
    FRAME_LEN_ZERO,
    FRAME_LEN_LARGE,
    FRAME_OWN_DISABLED,
    FRAME_SHORT,
    FRAME_LONG,
    FRAME_KEEP_BODY,
    FRAME_KEEP_LAST,
    FRAME_GAP
  } frame_kind_e;

  localparam int unsigned NUM_FRAME_KINDS = 12;

  typedef enum int {
    OUTCOME_FIRST_BEAT_DROP,
    OUTCOME_HIDDEN_DROP,
    OUTCOME_ERROR_TAIL
  } outcome_e;

  // frame stimulus
  class ingress_frame;
    rand logic   [           7:0] dest;
    rand logic   [           2:0] cls;
    rand logic   [BYTE_LEN_W-1:0] length;
    int unsigned                  error_beat;
    int unsigned                  length_low;
    int unsigned                  length_high;
    frame_kind_e                  kind;
    bit                           hide;
    int unsigned                  gap_limit;
    int unsigned                  declared_beats;
    int unsigned                  beats;
    logic        [    DATA_W-1:0] data           [];
    logic        [    KEEP_W-1:0] keep           [];
    bit                           last           [];
    int unsigned                  idle           [];

    constraint c_dest {
      (kind == FRAME_DEST_RANGE) -> dest >= NODES;
      (kind != FRAME_DEST_RANGE) -> dest < NODES;
      (kind == FRAME_DEST_DISABLED) -> dest != NODE_ID;
    }

    constraint c_class {
      (kind == FRAME_CLASS_RANGE) -> cls >= 4;
      (kind != FRAME_CLASS_RANGE) -> cls < 4;
    }

    constraint c_length {
      (kind == FRAME_LEN_ZERO) -> length == 0;
      (kind == FRAME_LEN_LARGE) -> length > MAX_FRAME_BYTES;
      (kind != FRAME_LEN_ZERO && kind != FRAME_LEN_LARGE) -> length inside {[1 : MAX_FRAME_BYTES]};
      (kind inside {FRAME_SHORT, FRAME_KEEP_BODY, FRAME_GAP}) -> length > KEEP_W;
      (kind != FRAME_LEN_ZERO && kind != FRAME_LEN_LARGE && !hide) ->
      length inside {[length_low : length_high]};
    }

    constraint c_hidden {
      (hide && kind inside {FRAME_LONG, FRAME_KEEP_LAST}) ->
      length inside {[KEEP_W * error_beat + 1 : KEEP_W * (error_beat + 1)]};
      (hide && kind inside {FRAME_SHORT, FRAME_KEEP_BODY, FRAME_GAP}) ->
      length > KEEP_W * (error_beat + 1);
    }

    function void post_randomize();
      int unsigned declared;
      int unsigned remainder;
      int unsigned hole;
      int unsigned bytes_last;
      logic [KEEP_W-1:0] keep_last;

      declared = (int'(length) + KEEP_W - 1) / KEEP_W;
      declared_beats = declared;
      remainder = int'(length) % KEEP_W;
      bytes_last = (remainder == 0) ? KEEP_W : remainder;
      keep_last = (bytes_last == KEEP_W) ? '1 : (KEEP_W'(1) << bytes_last) - 1'b1;

      // error position inside the declared length
      case (kind)
        FRAME_SHORT, FRAME_KEEP_BODY: if (!hide) error_beat = $urandom_range(declared - 2, 0);
        FRAME_GAP: if (!hide) error_beat = $urandom_range(declared - 1, 1);
        FRAME_LONG, FRAME_KEEP_LAST: error_beat = declared - 1;
        default: error_beat = 0;
      endcase

      // beats driven
      case (kind)
        FRAME_SHORT: beats = error_beat + 1;
        FRAME_LONG: beats = declared + $urandom_range(3, 1);
        FRAME_LEN_ZERO, FRAME_LEN_LARGE: beats = $urandom_range(3, 1);
        default: beats = declared;
      endcase

      data = new[beats];
      keep = new[beats];
      last = new[beats];
      idle = new[beats];
      for (int unsigned beat = 0; beat < beats; beat++) begin
        for (int word = 0; word < DATA_W / 32; word++) data[beat][32*word+:32] = $urandom();
        keep[beat] = '1;
        last[beat] = (beat == beats - 1);
        idle[beat] = (beat == 0) ? $urandom_range(3, 0) : $urandom_range(gap_limit, 0);
        if ($urandom_range(3, 0) != 0 && beat != 0) idle[beat] = 0;
      end
      if (kind inside {FRAME_GOOD, FRAME_DEST_RANGE, FRAME_DEST_DISABLED, FRAME_CLASS_RANGE,
                       FRAME_OWN_DISABLED, FRAME_GAP, FRAME_KEEP_BODY}) begin
        keep[beats-1] = keep_last;
      end

      // injected fault
      case (kind)
        FRAME_KEEP_BODY: begin
          hole = $urandom_range(KEEP_W - 1, 0);
          keep[error_beat][hole] = 1'b0;
        end
        FRAME_KEEP_LAST: begin
          if ($urandom_range(1, 0) == 0 && bytes_last > 2) begin
            hole = $urandom_range(bytes_last - 2, 0);
            keep[error_beat] = keep_last;
            keep[error_beat][hole] = 1'b0;
          end else begin
            keep[error_beat] = keep_last;
            while (keep[error_beat] == keep_last) begin
              hole = $urandom_range(KEEP_W, 0);
              keep[error_beat] = (hole == KEEP_W) ? '1 : (KEEP_W'(1) << hole) - 1'b1;
            end
          end
        end
        FRAME_GAP: idle[error_beat] = gap_limit + 1 + $urandom_range(4, 0);
        FRAME_OWN_DISABLED: begin
          if ($urandom_range(2, 0) == 0 && beats > 1) begin
            hole = $urandom_range(KEEP_W - 1, 0);
            keep[0][hole] = 1'b0;
          end
        end
        default:   ;
      endcase
    endfunction
  endclass

  // expected flit on the inject side
  typedef struct {
    int unsigned  frame;
    bit           optional;
    bit           error_tail;
    inject_flit_t flit;
    payload_t     payload;
  } expected_flit_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [TIME_W-1:0] now;

  phk_axis_if #(.USER_W(S_TUSER_W)) axis ();
  phk_inject_if inject ();
  phk_stat_if stat ();

  phk_ingress #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .node_id(NODE_W'(NODE_ID)),
      .cfg   (cfg),
      .now   (now),
      .s_axis(axis),
      .inject(inject),
      .stat  (stat)
  );

  // payload check uses the primitive decoder
  payload_t observed_payload;
  logic     observed_single;
  logic     observed_double;

  phk_secded_dec #(
      .DATA_BITS(PAYLOAD_W)
  ) u_decoder (
      .code      (inject.flit.payload),
      .data      (observed_payload),
      .code_fixed(),
      .single_err(observed_single),
      .double_err(observed_double)
  );

  // test controls
  string test_name;
  int unsigned seed;
  int unsigned frame_count;
  int unsigned error_percent;
  int unsigned hide_percent;
  int unsigned ready_percent;
  int unsigned reset_interval;
  int unsigned gap_limit;
  ingress_frame frames[$];

  // admission back-pressure
  bit ready_random;
  int unsigned stall_request;
  int unsigned stall_left;

  // model state
  expected_flit_t expected[$];
  err_evt_t expected_errors[$];
  logic [NUM_ERR_KINDS-1:0] expected_seen[$];
  int unsigned multi_reports;
  bit model_in_frame;
  bit model_discard;
  bit model_presented;
  logic [TIME_W-1:0] model_presented_time;
  logic [TIME_W-1:0] model_birth;
  int unsigned model_index;
  int unsigned model_declared;
  logic [BYTE_LEN_W-1:0] model_length;
  logic [KEEP_W-1:0] model_keep_last;
  logic [7:0] model_dest;
  logic [2:0] model_cls;
  int unsigned model_idle_run;
  logic [GAP_W-1:0] model_gap_limit;
  bit model_head_seen;
  int unsigned model_pending;
  int unsigned model_frame;
  int unsigned model_frame_kind;
  bit previous_rst_n;

  // results
  longint unsigned counter_sum[NUM_COUNTERS];
  longint unsigned flits_taken;
  longint unsigned packets_taken;
  longint unsigned error_tails_taken;
  longint unsigned drops_expected;
  int unsigned outcome_seen[NUM_FRAME_KINDS][3];
  int unsigned first_cycle_transfers;
  int unsigned frames_done;
  bit beat_accepted;
  longint unsigned cycle;
  int unsigned errors_found;

  task automatic fail(string reason);
    $display("TEST FAILED: %0dx%0d: %s (cycle %0d)", MESH_X, MESH_Y, reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  assign inject.ready = rst_n && ready_random && (stall_request == 0) && (stall_left == 0);

  // admission model
  always @(negedge clk) begin
    ready_random = ($urandom_range(99, 0) < ready_percent);
    if (stall_left != 0) begin
      stall_left = stall_left - 1;
    end else if ($urandom_range(999, 0) < 5) begin
      stall_left = $urandom_range(40, 5);
    end
    now = now + 1'b1;
    if (stall_request != 0) stall_request = stall_request - 1;
  end

  // reference checks of one beat
  function automatic err_kind_e first_beat_kind(logic [7:0] dest, logic [2:0] cls,
                                                logic [BYTE_LEN_W-1:0] length, output bit found);
    found = 1'b1;
    if (dest >= NODES) return ERR_DEST_RANGE;
    if (!cfg.port_enable[dest]) return ERR_DEST_DISABLED;
    if (cls > 3) return ERR_CLASS_RANGE;
    if (length == 0 || length > MAX_FRAME_BYTES) return ERR_LEN_RANGE;
    found = 1'b0;
    return ERR_PROTOCOL;
  endfunction

  function automatic err_kind_e body_kind(int unsigned index, int unsigned declared,
                                          logic [KEEP_W-1:0] keep_last, logic tlast,
                                          logic [KEEP_W-1:0] tkeep, output bit found);
    found = 1'b1;
    if (tlast && index < declared - 1) return ERR_SHORT_FRAME;
    if (!tlast && index == declared - 1) return ERR_LONG_FRAME;
    if (index == declared - 1 && tkeep != keep_last) return ERR_KEEP_HOLE;
    if (index < declared - 1 && tkeep != '1) return ERR_KEEP_HOLE;
    found = 1'b0;
    return ERR_PROTOCOL;
  endfunction

  // every body check that fails on one beat
  function automatic logic [NUM_ERR_KINDS-1:0] body_seen(int unsigned index, int unsigned declared,
                                                         logic [KEEP_W-1:0] keep_last, logic tlast,
                                                         logic [KEEP_W-1:0] tkeep);
    logic [NUM_ERR_KINDS-1:0] seen;
    seen = '0;
    seen[ERR_SHORT_FRAME] = tlast && index < declared - 1;
    seen[ERR_LONG_FRAME] = !tlast && index == declared - 1;
    seen[ERR_KEEP_HOLE] = (index == declared - 1) ? (tkeep != keep_last) : (tkeep != '1);
    return seen;
  endfunction

  function automatic logic [KEEP_W-1:0] keep_for(logic [BYTE_LEN_W-1:0] length);
    int unsigned remainder = int'(length) % KEEP_W;
    return (remainder == 0) ? '1 : (KEEP_W'(1) << remainder) - 1'b1;
  endfunction

  function automatic void push_error(err_kind_e kind, int unsigned detail,
                                     logic [NUM_ERR_KINDS-1:0] seen = '0);
    err_evt_t event_expected;
    event_expected.valid  = 1'b1;
    event_expected.kind   = kind;
    event_expected.detail = DETAIL_W'(detail);
    expected_errors.push_back(event_expected);
    expected_seen.push_back((seen == '0) ? NUM_ERR_KINDS'(1) << kind : seen);
  endfunction

  function automatic void push_flit(bit optional, bit error_tail, flit_type_e ftype,
                                    logic [DATA_W-1:0] data, logic [KEEP_W-1:0] tkeep);
    expected_flit_t entry;
    entry.frame = model_frame;
    entry.optional = optional;
    entry.error_tail = error_tail;
    entry.flit = '0;
    entry.flit.ctrl.ftype = ftype;
    entry.flit.ctrl.error = error_tail;
    entry.flit.birth = model_birth;
    if (ftype[0]) begin
      entry.flit.hdr.dest = model_dest[NODE_W-1:0];
      entry.flit.hdr.src  = NODE_W'(NODE_ID);
      entry.flit.hdr.cls  = model_cls[CLASS_W-1:0];
      entry.flit.hdr.len  = LEN_W'(model_declared);
    end
    entry.payload.bytes = BYTES_W'($countones(tkeep));
    entry.payload.data  = data;
    expected.push_back(entry);
    model_pending++;
  endfunction

  // the frame ends in an error: a tail if its head was ever presented, otherwise a drop
  function automatic void close_with_error(err_kind_e kind, int unsigned detail, bit current_beat,
                                           logic [DATA_W-1:0] data,
                                           logic [NUM_ERR_KINDS-1:0] seen = '0);
    push_error(kind, detail, seen);
    if (model_head_seen) begin
      if (current_beat && model_index + 1 < model_declared) begin
        push_flit(1'b1, 1'b0, FLIT_BODY, data, '1);
      end
      push_flit(1'b0, 1'b1, FLIT_TAIL, '0, '0);
      outcome_seen[model_frame_kind][OUTCOME_ERROR_TAIL]++;
    end else begin
      repeat (model_pending) void'(expected.pop_back());
      model_pending = 0;
      drops_expected++;
      outcome_seen[model_frame_kind][OUTCOME_HIDDEN_DROP]++;
    end
    model_in_frame = 1'b0;
  endfunction

  // monitor and reference model, from the first reset on
  bit reset_seen;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");
    if (reset_seen) monitor_cycle();
    if (!rst_n) reset_seen = 1'b1;
  end

  task automatic monitor_cycle();

    // counters and error reports
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      counter_sum[index] += stat.inc[index];
    end
    if (stat.err.valid) begin
      if (expected_errors.size() == 0) begin
        fail($sformatf("unexpected error report kind %0d detail %0d", stat.err.kind, stat.err.detail
             ));
      end else if (stat.err != expected_errors[0] || stat.err_seen != expected_seen[0]) begin
        fail($sformatf(
             "error report kind %0d detail %0d kinds %04h, expected kind %0d detail %0d kinds %04h",
             stat.err.kind,
             stat.err.detail,
             stat.err_seen,
             expected_errors[0].kind,
             expected_errors[0].detail,
             expected_seen[0]
             ));
      end
      if ($countones(stat.err_seen) > 1) multi_reports++;
      void'(expected_errors.pop_front());
      void'(expected_seen.pop_front());
    end else if (stat.err_seen != '0) begin
      fail($sformatf("error kinds %04h without an error report", stat.err_seen));
    end

    beat_accepted = 1'b0;
    if (!rst_n) begin
      if (axis.tready) fail("tready high in reset");
      expected.delete();
      model_in_frame  = 1'b0;
      model_discard   = 1'b0;
      model_presented = 1'b0;
      model_pending   = 0;
    end else begin
      if (!previous_rst_n && axis.tvalid) begin
        if (!axis.tready) fail("beat refused in the first cycle after reset");
        first_cycle_transfers++;
      end

      // head presented to the admission unit
      if (model_in_frame && inject.valid && model_pending != 0 &&
          expected.size() == model_pending) begin
        model_head_seen = 1'b1;
      end

      // first beat presentation time
      if (!model_in_frame && !model_discard && axis.tvalid && !model_presented) begin
        model_presented = 1'b1;
        model_presented_time = now;
      end

      // idle gap inside a frame
      if (model_in_frame && !axis.tvalid) begin
        model_idle_run++;
        if (model_idle_run > model_gap_limit) begin
          close_with_error(ERR_GAP, model_index, 1'b0, '0);
          model_discard = 1'b1;
        end
      end else begin
        model_idle_run = 0;
      end

      // accepted beat
      if (axis.tvalid && axis.tready) begin
        s_tuser_t user;
        bit found;
        err_kind_e kind;
        beat_accepted = 1'b1;
        user = axis.tuser;
        if (model_discard) begin
          model_discard = !axis.tlast;
        end else if (!model_in_frame) begin
          model_frame++;
          model_frame_kind = (frames_done < frames.size()) ? frames[frames_done].kind : 0;
          model_birth = model_presented ? model_presented_time : now;
          model_presented = 1'b0;
          model_dest = user.dest;
          model_cls = user.cls;
          model_length = user.length;
          model_declared = (int'(user.length) + KEEP_W - 1) / KEEP_W;
          model_keep_last = keep_for(user.length);
          model_index = 0;
          model_pending = 0;
          model_head_seen = 1'b0;
          model_idle_run = 0;
          model_gap_limit = cfg.gap_limit;

          // Every failing check sets its kind and the lowest kind is reported. A destination
          // out of range has no enable bit, and a bad length leaves the body checks out.
          begin
            logic [NUM_ERR_KINDS-1:0] seen;
            bit length_bad;
            length_bad = (user.length == 0 || user.length > MAX_FRAME_BYTES);
            seen = length_bad ? '0 : body_seen(0, model_declared, model_keep_last, axis.tlast,
                                               axis.tkeep);
            seen[ERR_DEST_RANGE] = (user.dest >= NODES);
            seen[ERR_DEST_DISABLED] = (user.dest < NODES) && !cfg.port_enable[user.dest];
            seen[ERR_CLASS_RANGE] = (user.cls > 3);
            seen[ERR_LEN_RANGE] = length_bad;
            seen[ERR_PORT_DISABLED] = !cfg.port_enable[NODE_ID];
            kind = first_beat_kind(user.dest, user.cls, user.length, found);
            if (found) begin
              push_error(kind,
                         (kind == ERR_LEN_RANGE) ? int'(user.length) : int'({user.cls, user.dest}),
                         seen);
              drops_expected++;
              model_discard = !axis.tlast;
            end else begin
              kind = body_kind(0, model_declared, model_keep_last, axis.tlast, axis.tkeep, found);
              if (!found && !cfg.port_enable[NODE_ID]) begin
                push_error(ERR_PORT_DISABLED, int'({user.cls, user.dest}), seen);
                drops_expected++;
                model_discard = !axis.tlast;
              end else if (found) begin
                push_error(kind, 0, seen);
                drops_expected++;
                outcome_seen[model_frame_kind][OUTCOME_FIRST_BEAT_DROP]++;
                model_discard = !axis.tlast;
              end else begin
                push_flit(1'b0, 1'b0, axis.tlast ? FLIT_HEAD_TAIL : FLIT_HEAD, axis.tdata,
                          axis.tkeep);
                model_in_frame = !axis.tlast;
                model_index = 1;
              end
            end
          end
        end else begin
          kind = body_kind(model_index, model_declared, model_keep_last, axis.tlast, axis.tkeep,
                           found);
          if (found) begin
            close_with_error(kind, model_index, 1'b1, axis.tdata,
                             body_seen(model_index, model_declared, model_keep_last, axis.tlast,
                                       axis.tkeep));
            model_discard = !axis.tlast;
          end else begin
            push_flit(1'b0, 1'b0, axis.tlast ? FLIT_TAIL : FLIT_BODY, axis.tdata, axis.tkeep);
            model_in_frame = !axis.tlast;
            model_index++;
          end
        end
      end

      // flit taken by the admission unit
      if (inject.valid && inject.ready) begin
        expected_flit_t entry;
        flits_taken++;
        if (expected.size() == 0) fail("flit sent with none expected");
        entry = expected.pop_front();
        if (entry.optional && inject.flit.ctrl.error) begin
          if (entry.frame == model_frame) model_pending--;
          if (expected.size() == 0) fail("error tail missing");
          entry = expected.pop_front();
        end
        if (entry.frame == model_frame && model_pending != 0) model_pending--;
        if (entry.error_tail) begin
          if (inject.flit.ctrl != entry.flit.ctrl || inject.flit.hdr != '0 ||
              inject.flit.birth != entry.flit.birth || observed_double || observed_single) begin
            fail($sformatf("bad error tail of frame %0d", entry.frame));
          end
          error_tails_taken++;
        end else begin
          if (inject.flit.ctrl != entry.flit.ctrl) begin
            fail($sformatf(
                 "frame %0d ctrl %p, expected %p", entry.frame, inject.flit.ctrl, entry.flit.ctrl));
          end
          if (inject.flit.hdr != entry.flit.hdr) begin
            fail($sformatf(
                 "frame %0d header %p, expected %p", entry.frame, inject.flit.hdr, entry.flit.hdr));
          end
          if (inject.flit.birth != entry.flit.birth) begin
            fail($sformatf(
                 "frame %0d birth %0d, expected %0d",
                 entry.frame,
                 inject.flit.birth,
                 entry.flit.birth
                 ));
          end
          if (observed_single || observed_double || observed_payload != entry.payload ||
              inject.flit.payload[PAYLOAD_W-1:0] != entry.payload) begin
            fail($sformatf("frame %0d payload mismatch", entry.frame));
          end
          if (entry.flit.ctrl.ftype[0]) packets_taken++;
        end
      end

      if (expected.size() > QUEUE_DEPTH + 2) begin
        fail("ingress took more beats than its queue can hold");
      end
    end
    previous_rst_n = rst_n;
  endtask

  // one beat handed over, waiting through refusals
  task automatic drive_beat(ingress_frame frame, int unsigned beat, output bit reset_hit);
    reset_hit = 1'b0;
    repeat (frame.idle[beat]) begin
      axis.tvalid = 1'b0;
      tick(reset_hit);
      if (reset_hit) return;
    end
    axis.tvalid = 1'b1;
    axis.tdata  = frame.data[beat];
    axis.tkeep  = frame.keep[beat];
    axis.tlast  = frame.last[beat];
    axis.tuser  = {frame.length, frame.cls, frame.dest};
    do begin
      tick(reset_hit);
      if (reset_hit) return;
    end while (!beat_accepted);
  endtask

  // one cycle of the driver, with a reset in the reset test
  longint unsigned next_reset;

  task automatic tick(output bit reset_hit);
    @(negedge clk);
    reset_hit = 1'b0;
    if (reset_interval != 0 && cycle >= next_reset) begin
      rst_n = 1'b0;
      axis.tvalid = 1'b0;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      rst_n = 1'b1;
      next_reset = cycle + $urandom_range(reset_interval, reset_interval / 4);
      reset_hit = 1'b1;
    end
  endtask

  task automatic build_frames();
    frame_kind_e hidden_kinds[5] = '{
        FRAME_SHORT,
        FRAME_LONG,
        FRAME_KEEP_BODY,
        FRAME_KEEP_LAST,
        FRAME_GAP
    };
    for (int unsigned index = 0; index < frame_count; index++) begin
      ingress_frame frame = new();
      int unsigned  roll = $urandom_range(99, 0);
      frame.gap_limit = gap_limit;
      if (error_percent != 0 && $urandom_range(3, 0) == 0) frame.gap_limit = $urandom_range(12, 0);
      frame.kind = FRAME_GOOD;
      frame.hide = 1'b0;
      if (hide_percent != 0 && index % 8 == 3) begin
        frame.kind = hidden_kinds[(index/8)%4];
      end else if (hide_percent != 0 && index % 8 == 6) begin
        frame.kind = FRAME_GOOD;
      end else if (hide_percent != 0 && index % 8 == 7) begin
        // scheduled body error behind a held frame, so every kind meets a queued head
        frame.kind = hidden_kinds[(index/8)%5];
        frame.hide = 1'b1;
        frame.error_beat = $urandom_range(2, 1);
      end else if (roll < error_percent) begin
        frame.kind = frame_kind_e'($urandom_range(NUM_FRAME_KINDS - 1, 1));
        if (frame.kind inside {FRAME_SHORT, FRAME_LONG, FRAME_KEEP_BODY, FRAME_KEEP_LAST,
                               FRAME_GAP} && index != 0 && frames[index-1].kind == FRAME_GOOD) begin
          frame.hide = ($urandom_range(99, 0) < hide_percent);
          frame.error_beat = $urandom_range(2, 1);
        end
      end
      case ($urandom_range(
          2, 0
      ))
        0: begin
          frame.length_low  = 1;
          frame.length_high = 64;
        end
        1: begin
          frame.length_low  = 65;
          frame.length_high = 1024;
        end
        default: begin
          frame.length_low  = 1025;
          frame.length_high = MAX_FRAME_BYTES;
        end
      endcase
      if (frame.kind inside {FRAME_SHORT, FRAME_KEEP_BODY, FRAME_GAP} && frame.length_low == 1) begin
        frame.length_low = KEEP_W + 1;
      end

      // errors on the first beat, before any flit exists
      if (!frame.hide && ($urandom_range(3, 0) == 0 || (hide_percent != 0 && index % 8 == 3))) begin
        if (frame.kind inside {FRAME_LONG, FRAME_KEEP_LAST}) begin
          frame.length_low  = 1;
          frame.length_high = KEEP_W;
        end else if (frame.kind inside {FRAME_SHORT, FRAME_KEEP_BODY}) begin
          frame.length_low  = KEEP_W + 1;
          frame.length_high = 2 * KEEP_W;
        end
      end
      if (!frame.randomize()) fail($sformatf("randomization failed for %s", frame.kind.name()));
      frames.push_back(frame);
    end
  endtask

  // A second check fails on the beat of the first: a hole in the short or long beat, a class
  // or length out of range beside a bad head field, or a destination out of range at a
  // disabled port.
  task automatic add_second_checks();
    foreach (frames[index]) begin
      ingress_frame frame = frames[index];
      if (frame.hide) continue;
      case (frame.kind)
        FRAME_SHORT: frame.keep[frame.error_beat] = {1'b0, {(KEEP_W - 1) {1'b1}}};
        FRAME_LONG: frame.keep[frame.error_beat] = ~frame.keep[frame.error_beat];
        FRAME_DEST_RANGE: frame.cls = 3'(4 + $urandom_range(3, 0));
        FRAME_CLASS_RANGE: frame.length = '0;
        FRAME_DEST_DISABLED: frame.length = BYTE_LEN_W'(MAX_FRAME_BYTES + 1);
        FRAME_OWN_DISABLED: frame.dest = 8'(NODES + $urandom_range(7, 0));
        default: ;
      endcase
    end
  endtask

  initial begin
    bit reset_hit;
    done = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "good";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frame_count)) frame_count = 150;
    if (!$value$plusargs("gap=%d", gap_limit)) gap_limit = 6;
    void'($urandom(seed * 16 + MESH_X));

    error_percent  = 0;
    hide_percent   = 0;
    ready_percent  = 80;
    reset_interval = 0;
    case (test_name)
      "good":  ready_percent = 70;
      "errors": begin
        error_percent = 60;
        hide_percent  = 50;
      end
      "reset": begin
        error_percent  = 20;
        reset_interval = 1500;
      end
      "two_checks": error_percent = 80;
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    next_reset = reset_interval;

    cfg = '0;
    cfg.port_enable = '0;
    cfg.port_enable[NODES-1:0] = '1;
    cfg.gap_limit = GAP_W'(gap_limit);
    cfg.stall_limit = STALL_LIMIT_RESET;
    now = TIME_W'($urandom());
    stall_request = 0;
    stall_left = 0;
    axis.tvalid = 1'b0;
    axis.tdata = '0;
    axis.tkeep = '0;
    axis.tlast = 1'b0;
    axis.tuser = '0;
    previous_rst_n = 1'b0;

    build_frames();
    multi_reports = 0;
    if (test_name == "two_checks") add_second_checks();

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // a transfer is offered in the first cycle after reset
    frames_done = 0;
    while (frames_done < frames.size()) begin
      ingress_frame frame;
      bit aborted;
      frame = frames[frames_done];
      aborted = 1'b0;

      cfg.gap_limit = GAP_W'(frame.gap_limit);
      if (frame.kind == FRAME_OWN_DISABLED) cfg.port_enable[NODE_ID] = 1'b0;
      if (frame.kind == FRAME_DEST_DISABLED) cfg.port_enable[frame.dest] = 1'b0;

      for (int unsigned beat = 0; beat < frame.beats && !aborted; beat++) begin
        if (frames_done + 1 < frames.size() && frames[frames_done+1].hide &&
            beat == frame.beats - 1) begin
          stall_request = 80;
        end
        drive_beat(frame, beat, reset_hit);
        if (frame.hide && beat == frame.error_beat) stall_request = 0;
        aborted = reset_hit;
      end
      if (frame.hide) stall_request = 0;
      axis.tvalid = 1'b0;
      cfg.port_enable[NODES-1:0] = '1;
      frames_done++;
      if (!aborted) tick(reset_hit);
      if (reset_hit) begin
        // restart right after reset so the first cycle carries a beat
        continue;
      end
    end

    // drain
    axis.tvalid = 1'b0;
    reset_interval = 0;
    ready_percent = 100;
    repeat (400) @(negedge clk);

    if (expected.size() != 0) fail($sformatf("%0d flits never sent", expected.size()));
    if (expected_errors.size() != 0) fail("error reports missing");
    if (counter_sum[CNT_RX_FLITS] != flits_taken) begin
      fail($sformatf("RX_FLITS %0d, expected %0d", counter_sum[CNT_RX_FLITS], flits_taken));
    end
    if (counter_sum[CNT_RX_PACKETS] != packets_taken) begin
      fail($sformatf("RX_PACKETS %0d, expected %0d", counter_sum[CNT_RX_PACKETS], packets_taken));
    end
    if (counter_sum[CNT_RX_ERROR_TAILS] != error_tails_taken) begin
      fail($sformatf(
           "RX_ERROR_TAILS %0d, expected %0d", counter_sum[CNT_RX_ERROR_TAILS], error_tails_taken));
    end
    if (counter_sum[CNT_RX_DROPS] != drops_expected) begin
      fail($sformatf("RX_DROPS %0d, expected %0d", counter_sum[CNT_RX_DROPS], drops_expected));
    end
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (!(index inside {CNT_RX_FLITS, CNT_RX_PACKETS, CNT_RX_ERROR_TAILS, CNT_RX_DROPS}) &&
          counter_sum[index] != 0) begin
        fail($sformatf("counter %0d moved", index));
      end
    end
    if (packets_taken == 0) fail("no packet delivered");

    // every body check must have been seen both before and after the head left
    if (test_name == "errors") begin
      frame_kind_e body_kinds[5] = '{
          FRAME_SHORT,
          FRAME_LONG,
          FRAME_KEEP_BODY,
          FRAME_KEEP_LAST,
          FRAME_GAP
      };
      foreach (body_kinds[index]) begin
        if (outcome_seen[body_kinds[index]][OUTCOME_HIDDEN_DROP] == 0 ||
            outcome_seen[body_kinds[index]][OUTCOME_ERROR_TAIL] == 0) begin
          fail($sformatf(
               "%s not covered: hidden drops %0d, error tails %0d",
               body_kinds[index].name(),
               outcome_seen[body_kinds[index]][OUTCOME_HIDDEN_DROP],
               outcome_seen[body_kinds[index]][OUTCOME_ERROR_TAIL]
               ));
        end
      end
      foreach (body_kinds[index]) begin
        if (body_kinds[index] != FRAME_GAP &&
            outcome_seen[body_kinds[index]][OUTCOME_FIRST_BEAT_DROP] == 0) begin
          fail($sformatf("%s on the first beat not covered", body_kinds[index].name()));
        end
      end
    end
    if (test_name == "two_checks" && multi_reports < 20) begin
      fail($sformatf("only %0d reports with two kinds", multi_reports));
    end
    if (test_name == "reset" && first_cycle_transfers == 0) begin
      fail("no transfer in the first cycle after reset");
    end

    $display(
        "%0dx%0d: frames %0d, packets %0d, error tails %0d, drops %0d, flits %0d, resets with a beat %0d, reports with several kinds %0d",
        MESH_X, MESH_Y, frames.size(), packets_taken, error_tails_taken, drops_expected,
        flits_taken, first_cycle_transfers, multi_reports);
    done = 1'b1;
  end

endmodule
