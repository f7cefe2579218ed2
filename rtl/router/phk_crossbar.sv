module phk_crossbar
  import phk_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
          phk_router_read_if.crossbar read [NUM_PORTS],
          phk_router_slot_if.crossbar slot [NUM_PORTS]
);

  stored_flit_t [NUM_PORTS-1:0]             read_flit;
  logic         [NUM_PORTS-1:0][PORT_W-1:0] source_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign read_flit[port] = read[port].flit;
  end

  for (genvar out = 0; out < NUM_PORTS; out++) begin : gen_output
    // select registered with the buffer read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        source_q[out] <= '0;
      end else if (slot[out].valid) begin
        source_q[out] <= slot[out].source;
      end
    end

    assign slot[out].flit = read_flit[source_q[out]];
  end

endmodule
