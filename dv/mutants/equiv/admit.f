rtl/pkg/phk_pkg.sv
rtl/if/phk_inject_if.sv
rtl/if/phk_link_if.sv
rtl/if/phk_space_if.sv
rtl/if/phk_stat_if.sv
rtl/prim/phk_secded_enc.sv
rtl/prim/phk_secded_dec.sv
rtl/prim/phk_ram_1r1w.sv
rtl/prim/phk_ram_ecc.sv
rtl/prim/phk_rr_arb.sv
rtl/admit/phk_admit.sv
