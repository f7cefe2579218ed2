rtl/admit/phk_admit.sv
rtl/admit/phk_ack_router.sv
rtl/admit/phk_admit_checker.sv
rtl/admit/phk_ack_router_checker.sv
