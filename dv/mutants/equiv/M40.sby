[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang --top phk_input_unit_miter -f equiv/input_unit.f gate.sv equiv/phk_input_unit_miter.sv
prep -top phk_input_unit_miter
flatten
memory_map
opt_clean
setundef -zero -init

[files]
rtl $PHK_ROOT/rtl
equiv $PHK_ROOT/dv/mutants/equiv
gate.sv
