`verilator_config

// package constants are shared with units and software that use only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/phk_pkg.sv"

// Every message that reaches the admission checker is addressed to its own node, and space
// is not held per class, so its message model reads neither field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/admit/phk_admit_checker.sv" -match "Bits of signal are not used: 'msg_held'[25:20,10:9]"
