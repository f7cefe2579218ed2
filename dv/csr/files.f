-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/csr/csr.f
rtl/top/phk_tile_stats.sv
rtl/top/phk_tile_stats_checker.sv
rtl/top/phk_reset_guard.sv
rtl/top/phk_reset_guard_checker.sv
dv/csr/tb_csr_env.sv
dv/csr/tb_csr_tile.sv
dv/csr/tb_csr.sv
