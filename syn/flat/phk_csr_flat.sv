module phk_csr_flat
  import phk_pkg::*;
#(
    parameter  int unsigned MESH_X = 8,
    parameter  int unsigned MESH_Y = 8,
    localparam int unsigned NODES  = MESH_X * MESH_Y
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            psel,
    input  logic                                            penable,
    input  logic                                            pwrite,
    input  logic     [   APB_ADDR_W-1:0]                    paddr,
    input  logic     [             31:0]                    pwdata,
    input  logic     [              3:0]                    pstrb,
    output logic     [             31:0]                    prdata,
    output logic                                            pready,
    output logic                                            pslverr,
    output logic                                            irq,
    output cfg_t                                            tile_cfg,
    output logic                                            tile_counters_clear,
    output logic     [        NODES-1:0]                    tile_rd_valid,
    output logic     [COUNTER_IDX_W-1:0]                    tile_rd_index,
    input  logic     [        NODES-1:0]                    tile_rd_ack,
    input  logic     [        NODES-1:0][    COUNTER_W-1:0] tile_rd_data,
    input  logic     [        NODES-1:0][NUM_ERR_KINDS-1:0] tile_err_seen,
    input  err_evt_t [        NODES-1:0]                    tile_err_first
);

  phk_apb_if apb ();
  phk_csr_if tiles[NODES] ();

  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // The register block drives the same configuration, clear and read index to every
  // tile, so only the copy of tile 0 leaves the block. The fabric fans it out.
  assign tile_cfg = tiles[0].cfg;
  assign tile_counters_clear = tiles[0].counters_clear;
  assign tile_rd_index = tiles[0].rd_index;

  for (genvar node = 0; node < NODES; node++) begin : gen_tile
    assign tile_rd_valid[node] = tiles[node].rd_valid;
    assign tiles[node].rd_ack = tile_rd_ack[node];
    assign tiles[node].rd_data = tile_rd_data[node];
    assign tiles[node].err_seen = tile_err_seen[node];
    assign tiles[node].err_first = tile_err_first[node];
  end

  phk_csr #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_csr (
      .clk  (clk),
      .rst_n(rst_n),
      .apb  (apb),
      .tiles(tiles),
      .irq  (irq)
  );

endmodule
