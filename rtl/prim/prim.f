rtl/prim/phk_secded_enc.sv
rtl/prim/phk_secded_dec.sv
rtl/prim/phk_dual_select.sv
rtl/prim/phk_rr_arb.sv
rtl/prim/phk_age_arb.sv
rtl/prim/phk_fifo.sv
rtl/prim/phk_skid.sv
rtl/prim/phk_ram_1r1w.sv
rtl/prim/phk_ram_1p.sv
rtl/prim/phk_ram_ecc.sv
rtl/prim/phk_fifo_checker.sv
rtl/prim/phk_skid_checker.sv
rtl/prim/phk_rr_arb_checker.sv
rtl/prim/phk_age_arb_checker.sv
rtl/prim/phk_ram_1r1w_checker.sv
rtl/prim/phk_ram_1p_checker.sv
rtl/prim/phk_ram_ecc_checker.sv
