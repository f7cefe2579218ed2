rtl/top/phk_tile_stats.sv
rtl/top/phk_tile_stats_checker.sv
rtl/top/phk_reset_guard.sv
rtl/top/phk_reset_guard_checker.sv
rtl/top/phk_node.sv
rtl/top/phk_fabric.sv
rtl/top/phk_fabric_checker.sv
