module phk_crossbar
  import phk_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          phk_router_read_if.crossbar read [NUM_PORTS],
          phk_router_slot_if.crossbar slot [NUM_PORTS]
);

  logic         [NUM_PORTS-1:0]             select_valid;
  logic         [NUM_PORTS-1:0][PORT_W-1:0] select_source;
  stored_flit_t [NUM_PORTS-1:0]             read_flit;
  stored_flit_t [NUM_PORTS-1:0]             out_flit;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign select_valid[port] = slot[port].valid;
    assign select_source[port] = slot[port].source;
    assign read_flit[port] = read[port].flit;
    assign slot[port].flit = out_flit[port];
  end

  logic [NUM_PORTS-1:0][PORT_W-1:0] source_q;

  // select registered with the buffer read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_q <= '0;
    end else begin
      for (int out = 0; out < NUM_PORTS; out++) begin
        if (select_valid[out]) begin
          source_q[out] <= select_source[out];
        end
      end
    end
  end

  always_comb begin
    for (int out = 0; out < NUM_PORTS; out++) begin
      out_flit[out] = read_flit[source_q[out]];
    end
  end

endmodule
