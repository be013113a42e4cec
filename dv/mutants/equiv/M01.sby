# Unbounded proof, abc pdr finds the invariant that held_err_q is only read
# while held_count_q is nonzero.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/eu_pkg.sv gold.sv gate.sv miter.sv --top miter
prep -top miter

[files]
gold.sv
gate.sv
miter.sv
