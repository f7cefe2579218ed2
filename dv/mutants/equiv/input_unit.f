rtl/pkg/phk_pkg.sv
rtl/if/phk_link_if.sv
rtl/if/phk_router_front_if.sv
rtl/if/phk_router_grant_if.sv
rtl/if/phk_router_read_if.sv
rtl/if/phk_router_ecc_if.sv
rtl/prim/phk_secded_enc.sv
rtl/prim/phk_secded_dec.sv
rtl/prim/phk_dual_select.sv
rtl/prim/phk_ram_1r1w.sv
rtl/router/phk_input_unit.sv
