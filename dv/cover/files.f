dv/cover/phk_ack_router_cover.sv
dv/cover/phk_admit_cover.sv
dv/cover/phk_csr_cover.sv
dv/cover/phk_egress_decide_cover.sv
dv/cover/phk_egress_grant_cover.sv
dv/cover/phk_egress_output_cover.sv
dv/cover/phk_egress_reader_cover.sv
dv/cover/phk_ingress_cover.sv
dv/cover/phk_output_unit_cover.sv
dv/cover/phk_router_cover.sv
dv/cover/phk_stat_cover.sv
dv/cover/phk_switch_accept_cover.sv
dv/cover/phk_switch_age_cover.sv
dv/cover/phk_switch_arb_cover.sv
