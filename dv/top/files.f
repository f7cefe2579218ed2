+define+PHK_SIM_FAULTS
+incdir+dv/common
-f rtl/phk.f
+incdir+dv/top
dv/common/phk_fault_pkg.sv
dv/common/phk_fault.cpp
dv/top/phk_tb_pkg.sv
dv/top/tb_top.sv
