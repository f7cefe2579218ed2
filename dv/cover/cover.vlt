`verilator_config

// testbenches, cover modules and the RAM fault hook are not part of the design
coverage_off -file "dv/*"

// simulator std package
coverage_off -file "*/verilated_std.sv"

// bound checkers hold only assertions and their bookkeeping
coverage_off -file "rtl/*_checker.sv"

// the check-bit masks are built by functions that run only at elaboration
coverage_off -file "rtl/prim/phk_secded_enc.sv" -lines 12-32
coverage_off -file "rtl/prim/phk_secded_dec.sv" -lines 14-24

// wrapper that Verilator writes for the tile library
coverage_off -file "*/tile/phk_node.sv"
