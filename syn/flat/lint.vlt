`verilator_config

// A unit alone uses only its own modports of an interface, so the members that no
// modport of the unit names are neither driven nor read in its wrapper.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv" -match "Signal is not driven, nor used: *"

// egress package constants are shared by units that use only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/egress/phk_egress_pkg.sv"

// The egress is the end of the path, so the birth and age level of the link flit
// are not read there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/phk_link_if.sv" -match "Bits of signal are not used: 'flit'[294:272]"

// Only the bound checkers read these, and the checkers are left out of the layout
// lists, so synthesis removes the logic that drives them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/phk_output_unit.sv" -match "Signal is not used: 'owner'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/egress/phk_egress.sv" -match "Signal is not used: 'region_used'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/egress/phk_egress.sv" -match "Signal is not used: 'free_count'"

// The output unit of the local port has no escape clamp, so it ignores the fair
// share enable.
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/phk_output_unit.sv" -match "Signal is not used: 'fair_on'"

// The decide unit is laid out with 64 descriptors, so the top bit of a descriptor
// number returned by the reader is always 0 there.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/phk_egress_retire_if.sv" -match "Bits of signal are not used: 'desc'[6]"
