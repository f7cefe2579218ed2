+define+PHK_SIM_FAULTS
+define+PHK_TILE_LIBRARY
+define+PHK_UNIT_PROBES
+incdir+dv/common
-f dv/top/fabric.f
+incdir+dv/top
dv/common/phk_fault_pkg.sv
dv/common/phk_fault.cpp
dv/top/phk_tile_probe.cpp
dv/top/phk_landing_probe.cpp
dv/top/phk_state_probe.cpp
dv/top/phk_state_poke.cpp
dv/top/phk_admit_probe.cpp
dv/top/phk_tb_pkg.sv
dv/top/tb_top.sv
