`verilator_config

// one library for the 64 tiles instead of 64 inlined copies
hier_block -module "phk_node"
