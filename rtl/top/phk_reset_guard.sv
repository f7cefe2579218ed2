module phk_reset_guard
  import phk_pkg::*;
#(
    parameter int unsigned NODES = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [       NODE_W-1:0] node_id,
    input  logic                     reset_valid,
    input  logic [       NODE_W-1:0] reset_src,
    input  logic [       NODE_W-1:0] reset_dest,
    input  logic [        NODES-1:0] drained,
    input  logic                     read_valid,
    input  logic [COUNTER_IDX_W-1:0] read_index,
    output logic                     read_ack,
    output logic [    COUNTER_W-1:0] read_data
);

  logic                     reset_here;
  logic [        NODES-1:0] settling;
  logic [        NODES-1:0] undrained;
  logic [    MAX_NODES-1:0] blocked;
  logic                     request_valid;
  logic [COUNTER_IDX_W-1:0] request_index;
  logic [    COUNTER_W-1:0] answer;

  assign reset_here = reset_valid && (reset_src == node_id) && (32'(reset_dest) < NODES);

  // A reset sets the flag even when its destination reads drained in that cycle, because a head
  // sent in the same cycle is counted in used only from the next.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settling <= '0;
    end else begin
      for (int dest = 0; dest < NODES; dest++) begin
        if (reset_here && (reset_dest == NODE_W'(dest))) begin
          settling[dest] <= 1'b1;
        end else if (drained[dest]) begin
          settling[dest] <= 1'b0;
        end
      end
    end
  end

  assign undrained = settling & ~drained;
  assign blocked   = MAX_NODES'(undrained);

  // read, two cycles like the counters
  always_comb begin
    unique case (request_index)
      READ_GUARD_LO: answer = blocked[31:0];
      READ_GUARD_HI: answer = blocked[63:32];
      default: answer = COUNTER_W'(|settling);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      request_index <= '0;
      read_ack <= 1'b0;
      read_data <= '0;
    end else begin
      request_valid <= read_valid;
      request_index <= read_index;
      read_ack <= request_valid;
      read_data <= request_valid ? answer : '0;
    end
  end

endmodule
