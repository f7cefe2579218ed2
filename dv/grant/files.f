-f rtl/pkg/pkg.f
-f rtl/if/if.f
rtl/egress/phk_egress_grant.sv
rtl/egress/phk_egress_grant_checker.sv
dv/grant/tb_grant.sv
