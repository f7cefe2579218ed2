+define+PHK_SIM_FAULTS
+incdir+dv/common
dv/common/phk_fault_pkg.sv
-f rtl/phk.f
-GMESH_X=8
-GMESH_Y=8
dv/top/phk_tile_probe.sv
dv/top/phk_admit_probe.sv
dv/top8/phk_arb_probe.sv
