`verilator_config

// Verilator 5.052 builds this library but its top-level model still holds the whole tile and
// never calls it, so the 8x8 top-level verilation stays as large as a flat one.
hier_block -module "phk_node"
