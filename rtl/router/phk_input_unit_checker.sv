module phk_input_unit_checker
  import phk_pkg::*;
#(
    parameter  int unsigned CLASSES    = NUM_CLASSES,
    parameter  int unsigned DEPTH      = VC_DEPTH,
    localparam int unsigned VCS        = 2 * CLASSES,
    localparam int unsigned VC_INDEX_W = $clog2(VCS),
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned AHEAD      = 3,
    localparam int unsigned HELD_W     = $clog2(AHEAD + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  write_valid,
    input logic [VC_INDEX_W-1:0] write_vc,
    input logic [      VC_W-1:0] link_vc,
    input logic                  read_valid,
    input logic [VC_INDEX_W-1:0] read_vc,
    input logic                  first_pending,
    input logic                  second_valid,
    input logic [       VCS-1:0] sent,
    input logic [       VCS-1:0] front_valid,
    input logic [       VCS-1:0] front_head,
    input logic [       VCS-1:0] active,

    // side fields
    input logic   [ TIME_W-1:0]              now,
    input side_t                             arrival_side,
    input logic   [EPOCH_W-1:0]              arrival_birth,
    input logic   [  AGE_W-1:0]              arrival_level,
    input logic   [    VCS-1:0][  AGE_W-1:0] front_level,
    input logic   [    VCS-1:0][  PTR_W-1:0] write_ptr,
    input logic   [    VCS-1:0][  PTR_W-1:0] read_ptr,
    input logic   [    VCS-1:0][COUNT_W-1:0] fill,
    input logic   [    VCS-1:0][ HELD_W-1:0] held,
    input logic   [    VCS-1:0]              front_tail,
    input route_t [    VCS-1:0]              front_route,
    input logic   [    VCS-1:0]              front_ordered
);

  localparam longint EPOCH_RANGE = 1 << EPOCH_W;
  localparam int LIMIT_LOW = int'(EPOCH_RANGE) - (1 << AGE_BAND_W);
  localparam int LIMIT_HIGH = int'(EPOCH_RANGE) + (1 << (AGE_W - 1));

  // Side fields as written, by buffer address, and the age of the flit from the cycle
  // after its arrival on a count that neither stops nor wraps. A count in the band
  // starts below zero.
  side_t  [VCS-1:0][DEPTH-1:0] written;
  longint                      written_age    [VCS][DEPTH];
  longint                      written_epoch  [VCS][DEPTH];
  int                          written_limit  [VCS][DEPTH];
  logic                        written_misread[VCS][DEPTH];
  longint                      epoch_count;
  logic                        epoch_tick;
  logic   [  EPOCH_W-1:0]      arrival_elapsed;

  assign epoch_tick = now[AGE_SHIFT-1:0] == '1;
  assign arrival_elapsed = age_elapsed(time_epoch(now + 1'b1), arrival_birth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_count <= 0;
    end else begin
      epoch_count <= epoch_count + longint'(epoch_tick);
    end
  end

  // A flit misreads when its age has reached its limit by the first cycle in which it is
  // two places behind its front, because its birth may then have wrapped past what the two
  // arrival bits of the side RAM word show. No limit applies to a flit that arrived at the
  // top level.
  logic [VCS-1:0][PTR_W-1:0] limit_place;
  logic [VCS-1:0]            limit_reached;

  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      limit_place[vc] = read_ptr[vc] + PTR_W'(AHEAD);
      limit_reached[vc] = fill[vc] > COUNT_W'(AHEAD) &&
          written_limit[vc][limit_place[vc]] != 0 &&
          written_age[vc][limit_place[vc]] + epoch_count + longint'(epoch_tick) -
          written_epoch[vc][limit_place[vc]] >= longint'(written_limit[vc][limit_place[vc]]);
    end
  end

  always_ff @(posedge clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      if (limit_reached[vc]) written_misread[vc][limit_place[vc]] <= 1'b1;
    end
    if (write_valid) begin
      written[write_vc][write_ptr[write_vc]] <= arrival_side;
      written_misread[write_vc][write_ptr[write_vc]] <= 1'b0;
      written_epoch[write_vc][write_ptr[write_vc]] <= epoch_count + longint'(epoch_tick);
      if (arrival_level == AGE_W'(AGE_TOP)) begin
        written_age[write_vc][write_ptr[write_vc]] <= longint'(AGE_TOP);
        written_limit[write_vc][write_ptr[write_vc]] <= 0;
      end else begin
        written_age[write_vc][write_ptr[write_vc]] <= (arrival_elapsed > AGE_TOP) ?
            longint'(arrival_elapsed) - EPOCH_RANGE : longint'(arrival_elapsed);
        written_limit[write_vc][write_ptr[write_vc]] <=
            arrival_level[AGE_W-1] ? LIMIT_HIGH : LIMIT_LOW;
      end
    end
  end

  // buffer occupancy from writes and reads alone
  logic [VCS-1:0][COUNT_W-1:0] occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        occupancy[vc] <= occupancy[vc] + COUNT_W'(write_valid && write_vc == VC_INDEX_W'(vc)) -
            COUNT_W'(read_valid && read_vc == VC_INDEX_W'(vc));
      end
    end
  end

  link_vc_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> {1'b0, link_vc} < (VC_W + 1)'(VCS));

  one_read_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(first_pending && second_valid));

  for (genvar vc = 0; vc < VCS; vc++) begin : gen_vc
    no_buffer_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid && write_vc == VC_INDEX_W'(vc) |-> occupancy[vc] < COUNT_W'(DEPTH) ||
        (read_valid && read_vc == VC_INDEX_W'(vc)));

    no_read_of_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid && read_vc == VC_INDEX_W'(vc) |-> occupancy[vc] != '0);

    sent_from_front :
    assert property (@(posedge clk) disable iff (!rst_n) sent[vc] |-> front_valid[vc]);

    // the registers never hold more flits than the buffer
    side_registers_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(held[vc]) <= fill[vc]);

    side_front_held :
    assert property (@(posedge clk) disable iff (!rst_n) fill[vc] != '0 |-> held[vc] != '0);

    side_front_matches_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill[vc] != '0 |-> front_head[vc] == written[vc][read_ptr[vc]].ftype[0] &&
        front_tail[vc] == written[vc][read_ptr[vc]].ftype[1] &&
        front_route[vc] == written[vc][read_ptr[vc]].route &&
        front_ordered[vc] == written[vc][read_ptr[vc]].ordered);

    // A buffered front that has reached the top level keeps it until it leaves, and the
    // rest of its packet reads the top level behind it. The front level is already checked
    // when the flit is buffered, and otherwise it is the level of the link. A flit that
    // misread goes on from the level of its wrapped birth, which is its age less 4,096
    // epochs, and stops at the top level as any other.
    longint           rule_age;
    logic [AGE_W-1:0] rule_level;
    logic             front_topped_q;

    always_comb begin
      rule_age = written_age[vc][read_ptr[vc]] + epoch_count - written_epoch[vc][read_ptr[vc]];
      if (written_misread[vc][read_ptr[vc]]) rule_age -= longint'(1) << EPOCH_W;
      if (rule_age < 0) rule_level = '0;
      else if (rule_age > longint'(AGE_TOP)) rule_level = AGE_W'(AGE_TOP);
      else rule_level = AGE_W'(rule_age);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        front_topped_q <= 1'b0;
      end else if (sent[vc]) begin
        front_topped_q <= front_level[vc] == AGE_W'(AGE_TOP) && !front_tail[vc];
      end else if (fill[vc] != '0 && front_level[vc] == AGE_W'(AGE_TOP)) begin
        front_topped_q <= 1'b1;
      end
    end

    side_front_level :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill[vc] != '0 |->
        front_level[vc] == (front_topped_q ? AGE_W'(AGE_TOP) : rule_level));

    // a head waits for allocation, a body follows an allocated head
    head_only_between_packets :
    assert property (@(posedge clk) disable iff (!rst_n)
        front_valid[vc] |-> front_head[vc] == !active[vc]);
  end

endmodule

bind phk_input_unit phk_input_unit_checker #(
    .CLASSES(CLASSES),
    .DEPTH  (DEPTH)
) u_input_unit_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_valid  (in_link.valid),
    .write_vc     (ecc.arrival_vc),
    .link_vc      (in_link.vc),
    .read_valid   (read.valid),
    .read_vc      (read.vc),
    .first_pending(first_pending_q),
    .second_valid (grant.second_valid),
    .sent         (sent),
    .front_valid  (front.valid),
    .front_head   (front.head),
    .active       (front.active),
    .now          (now),
    .arrival_side (arrival_entry.side),
    .arrival_birth(in_link.flit.birth),
    .arrival_level(in_link.flit.level),
    .front_level  (front.level),
    .write_ptr    (write_ptr),
    .read_ptr     (read_ptr),
    .fill         (fill),
    .held         (held_q),
    .front_tail   (front.tail),
    .front_route  (front.route),
    .front_ordered(front.ordered)
);
