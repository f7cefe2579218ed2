module phk_router_crossbar_flat
  import phk_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic         [NUM_PORTS-1:0]             slot_valid,
    input  logic         [NUM_PORTS-1:0][PORT_W-1:0] slot_source,
    input  stored_flit_t [NUM_PORTS-1:0]             read_flit,
    output stored_flit_t [NUM_PORTS-1:0]             out_flit
);

  phk_router_read_if read[NUM_PORTS] ();
  phk_router_slot_if slot[NUM_PORTS] ();

  for (genvar port = 0; port < NUM_PORTS; port++) begin : gen_port
    assign read[port].flit = read_flit[port];
    assign slot[port].valid = slot_valid[port];
    assign slot[port].source = slot_source[port];
    assign out_flit[port] = slot[port].flit;
  end

  phk_crossbar u_crossbar (
      .clk  (clk),
      .rst_n(rst_n),
      .read (read),
      .slot (slot)
  );

endmodule
