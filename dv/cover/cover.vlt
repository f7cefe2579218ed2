`verilator_config

// testbenches and cover modules are not part of the design
coverage_off -file "dv/*"

// bound checkers hold only assertions and their bookkeeping
coverage_off -file "rtl/*_checker.sv"
