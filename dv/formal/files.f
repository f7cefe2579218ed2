rtl/pkg/phk_pkg.sv
rtl/if/phk_link_if.sv
rtl/if/phk_stat_if.sv
rtl/if/phk_router_front_if.sv
rtl/if/phk_router_grant_if.sv
rtl/if/phk_router_request_if.sv
rtl/if/phk_router_credit_if.sv
rtl/if/phk_router_read_if.sv
rtl/if/phk_router_slot_if.sv
rtl/if/phk_router_send_if.sv
rtl/if/phk_router_ecc_if.sv
rtl/prim/phk_secded_enc.sv
rtl/prim/phk_secded_dec.sv
rtl/prim/phk_dual_select.sv
rtl/prim/phk_rr_arb.sv
rtl/prim/phk_age_arb.sv
rtl/prim/phk_ram_1r1w.sv
rtl/router/phk_route_compute.sv
rtl/router/phk_vc_alloc.sv
rtl/router/phk_switch_age.sv
rtl/router/phk_switch_arb.sv
rtl/router/phk_switch_accept.sv
rtl/router/phk_switch_alloc.sv
rtl/router/phk_crossbar.sv
rtl/router/phk_input_unit.sv
rtl/router/phk_output_unit.sv
rtl/router/phk_router.sv
dv/formal/phk_formal_pkg.sv
dv/formal/phk_formal_env.sv
dv/formal/phk_formal_props.sv
dv/formal/phk_formal_router.sv
