+define+PHK_SIM_FAULTS
+incdir+dv/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/prim/prim.f
-f rtl/csr/csr.f
rtl/top/phk_fabric.sv
rtl/top/phk_fabric_checker.sv
+incdir+dv/top
dv/common/phk_fault_pkg.sv
dv/common/phk_fault.cpp
dv/top/phk_tb_pkg.sv
dv/top/tb_top.sv
dv/top8/tb_top8.sv
-GMESH_X=8
-GMESH_Y=8
