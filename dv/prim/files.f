+define+PHK_SIM_FAULTS
+incdir+dv/common
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/prim/prim.f
dv/common/phk_fault_pkg.sv
dv/common/phk_fault.cpp
dv/prim/tb_prim_secded.sv
dv/prim/tb_prim_rr.sv
dv/prim/tb_prim_age.sv
dv/prim/tb_prim_fifo.sv
dv/prim/tb_prim_skid.sv
dv/prim/tb_prim_ram.sv
dv/prim/tb_prim_ram_ecc.sv
dv/prim/tb_prim.sv
