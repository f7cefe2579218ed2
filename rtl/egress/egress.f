rtl/egress/phk_egress_pkg.sv
rtl/if/phk_egress_read_if.sv
rtl/if/phk_egress_progress_if.sv
rtl/if/phk_egress_lookup_if.sv
rtl/if/phk_egress_heads_if.sv
rtl/if/phk_egress_admit_if.sv
rtl/if/phk_egress_init_if.sv
rtl/if/phk_egress_ready_if.sv
rtl/if/phk_egress_retire_if.sv
rtl/if/phk_egress_port_if.sv
rtl/egress/phk_egress_queue.sv
rtl/egress/phk_egress_landing.sv
rtl/egress/phk_egress_decide.sv
rtl/egress/phk_egress_writer.sv
rtl/egress/phk_egress_pages.sv
rtl/egress/phk_egress_desc.sv
rtl/egress/phk_egress_classes.sv
rtl/egress/phk_egress_reader.sv
rtl/egress/phk_egress_output.sv
rtl/egress/phk_egress_grant.sv
rtl/egress/phk_egress.sv
rtl/egress/phk_egress_checker.sv
rtl/egress/phk_egress_grant_checker.sv
