-GMESH_X=4
-GMESH_Y=4
+define+PHK_SIM_FAULTS
+incdir+dv/common
dv/common/phk_fault_pkg.sv
-f rtl/phk.f
dv/top/phk_tile_probe.sv
dv/top/phk_landing_probe.sv
dv/top/phk_state_probe.sv
dv/top/phk_state_poke.sv
dv/top/phk_admit_probe.sv
