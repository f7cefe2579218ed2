module phk_crossbar
  import phk_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic         [NUM_PORTS-1:0]             select_valid,
    input  logic         [NUM_PORTS-1:0][PORT_W-1:0] select_source,
    input  stored_flit_t [NUM_PORTS-1:0]             read_flit,
    output stored_flit_t [NUM_PORTS-1:0]             out_flit
);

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
