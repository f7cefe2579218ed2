rtl/if/phk_space_if.sv
rtl/if/phk_apb_if.sv
rtl/if/phk_axis_if.sv
rtl/if/phk_csr_if.sv
rtl/if/phk_inject_if.sv
rtl/if/phk_link_if.sv
rtl/if/phk_router_credit_if.sv
rtl/if/phk_router_ecc_if.sv
rtl/if/phk_router_front_if.sv
rtl/if/phk_router_grant_if.sv
rtl/if/phk_router_read_if.sv
rtl/if/phk_router_request_if.sv
rtl/if/phk_router_send_if.sv
rtl/if/phk_router_slot_if.sv
rtl/if/phk_stat_if.sv
