+define+PHK_SIM_FAULTS
+incdir+dv/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/prim/prim.f
-f rtl/router/router.f
dv/common/phk_fault_pkg.sv
dv/common/phk_fault.cpp
dv/router/tb_router_pkg.sv
dv/router/tb_router.sv
