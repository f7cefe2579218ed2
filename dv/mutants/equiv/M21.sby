[options]
mode prove

[engines]
abc scorr; pdr

[script]
read_slang --top phk_admit_miter -f equiv/admit.f gate.sv equiv/phk_admit_miter.sv
prep -top phk_admit_miter
flatten
memory_map
opt_clean
setundef -zero -init

[files]
rtl $PHK_ROOT/rtl
equiv $PHK_ROOT/dv/mutants/equiv
gate.sv
