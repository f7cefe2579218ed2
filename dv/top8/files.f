+define+PHK_SIM_FAULTS
+define+PHK_TILE_LIBRARY
+incdir+dv/common
-f dv/top8/fabric.f
+incdir+dv/top
dv/common/phk_fault_pkg.sv
dv/common/phk_fault.cpp
dv/top/phk_tile_probe.cpp
dv/top/phk_admit_probe.cpp
dv/top8/phk_arb_probe.cpp
dv/top/phk_tb_pkg.sv
dv/top/tb_top.sv
dv/top8/tb_top8.sv
-GMESH_X=8
-GMESH_Y=8
