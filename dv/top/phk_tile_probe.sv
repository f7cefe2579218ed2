// Reports the configuration register of each tile through DPI, where the tile is a compiled
// library and the testbench cannot reach inside it by name.
module phk_tile_probe
  import phk_pkg::*;
(
    input logic              clk,
    input logic [NODE_W-1:0] node_id,
    input cfg_t              cfg
);

  localparam int unsigned CFG_BITS = $bits(cfg_t);
  localparam int unsigned CFG_WORDS = (CFG_BITS + 31) / 32;

  import "DPI-C" function void phk_tile_cfg_seen(
    input int unsigned node,
    input int unsigned words,
    input bit [CFG_BITS-1:0] value
  );

  always @(cfg or node_id) phk_tile_cfg_seen(32'(node_id), CFG_WORDS, cfg);

endmodule

bind phk_node phk_tile_probe u_tile_probe (
    .clk(clk),
    .node_id(node_id),
    .cfg(cfg)
);
