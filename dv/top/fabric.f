-GMESH_X=4
-GMESH_Y=4
-f rtl/pkg/pkg.f
-f rtl/if/if.f
-f rtl/prim/prim.f
-f rtl/csr/csr.f
rtl/top/phk_fabric.sv
rtl/top/phk_fabric_checker.sv
