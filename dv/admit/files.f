+define+PHK_SIM_FAULTS
+incdir+dv/common
+incdir+dv/admit
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/prim/prim.f
-f rtl/admit/admit.f
dv/common/phk_fault_pkg.sv
dv/common/phk_fault.cpp
dv/admit/tb_admit.sv
