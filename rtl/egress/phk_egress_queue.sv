module phk_egress_queue #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PUSHES = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned POINTER_W = $clog2(DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [ PUSHES-1:0]            push,
    input  logic [ PUSHES-1:0][WIDTH-1:0] push_data,
    input  logic                          pop,
    output logic [  WIDTH-1:0]            pop_data,
    output logic                          next_valid,
    output logic [  WIDTH-1:0]            next_data,
    output logic                          empty,
    output logic [COUNT_W-1:0]            count
);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [WIDTH-1:0] head_q;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [POINTER_W-1:0] second_pointer;
  logic [PUSHES-1:0][POINTER_W-1:0] slot;
  logic [COUNT_W-1:0] push_count;
  logic [WIDTH-1:0] first_pushed;
  logic [WIDTH-1:0] head_next;
  logic read_enable;

  if ((1 << POINTER_W) != DEPTH) begin : gen_depth_check
    $error("phk_egress_queue needs a power-of-two DEPTH");
  end

  // pushes fill consecutive entries in port order
  always_comb begin
    push_count   = '0;
    first_pushed = push_data[0];
    for (int i = PUSHES - 1; i >= 0; i--) begin
      if (push[i]) first_pushed = push_data[i];
    end
    for (int i = 0; i < PUSHES; i++) begin
      slot[i]    = write_pointer + POINTER_W'(push_count);
      push_count = push_count + COUNT_W'(push[i]);
    end
  end

  assign empty = (count == '0);
  assign read_enable = pop && !empty;
  assign second_pointer = read_pointer + 1'b1;

  // The head is kept in its own register so the reader does not see the array mux. Its
  // next value is given out for tables that are read a cycle ahead only when that entry is
  // already held, which keeps the pushes off the read address. A head pushed into an empty
  // queue is therefore not read ahead.
  assign pop_data = head_q;

  assign next_valid = (count > COUNT_W'(read_enable));
  assign next_data = read_enable ? entries[second_pointer] : head_q;

  always_comb begin
    head_next = next_data;
    if ((read_enable && (count == COUNT_W'(1))) || empty) begin
      head_next = first_pushed;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < PUSHES; i++) begin
      if (push[i]) begin
        entries[slot[i]] <= push_data[i];
      end
    end
    head_q <= head_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count <= '0;
    end else begin
      write_pointer <= write_pointer + POINTER_W'(push_count);
      read_pointer <= read_pointer + POINTER_W'(read_enable);
      count <= count + push_count - COUNT_W'(read_enable);
    end
  end

endmodule
