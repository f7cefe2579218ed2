module phk_reset_guard_checker
  import phk_pkg::*;
#(
    parameter int unsigned NODES = 16
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 reset_here,
    input logic [   NODE_W-1:0] reset_dest,
    input logic [    NODES-1:0] settling,
    input logic [    NODES-1:0] drained,
    input logic                 read_valid,
    input logic                 read_ack,
    input logic [COUNTER_W-1:0] read_data
);

  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> ##2 read_ack);

  data_only_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !read_ack |-> read_data == '0);

  // destinations reset in this cycle
  logic [NODES-1:0] reset_of;

  always_comb begin
    for (int dest = 0; dest < NODES; dest++) begin
      reset_of[dest] = reset_here && (reset_dest == NODE_W'(dest));
    end
  end

  for (genvar dest = 0; dest < NODES; dest++) begin : gen_dest
    reset_sets_flag :
    assert property (@(posedge clk) disable iff (!rst_n) reset_of[dest] |=> settling[dest]);

    flag_rises_on_reset :
    assert property (@(posedge clk) disable iff (!rst_n)
        !settling[dest] && !reset_of[dest] |=> !settling[dest]);

    flag_holds_until_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        settling[dest] && !drained[dest] |=> settling[dest]);

    flag_clears_when_drained :
    assert property (@(posedge clk) disable iff (!rst_n)
        settling[dest] && drained[dest] && !reset_of[dest] |=> !settling[dest]);
  end

endmodule

bind phk_reset_guard phk_reset_guard_checker #(
    .NODES(NODES)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .reset_here(reset_here),
    .reset_dest(reset_dest),
    .settling(settling),
    .drained(drained),
    .read_valid(read_valid),
    .read_ack(read_ack),
    .read_data(read_data)
);
