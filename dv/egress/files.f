+incdir+dv/egress
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/prim/prim.f
-f rtl/egress/egress.f
dv/egress/tb_egress_pkg.sv
dv/egress/tb_egress_bench.sv
dv/egress/tb_egress.sv
