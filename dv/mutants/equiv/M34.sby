# Unbounded proof by induction that ready_to_fill, the only reader of
# clear_done_q, is the same in both copies after reset. M34.net shows that
# nothing else of the mutant differs. abc pdr did not converge on the clear
# address counter in ten minutes, so the invariant is written in M34.sv.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/eu_pkg.sv @ROOT@/rtl/common/eu_math_pkg.sv @ROOT@/rtl/fft/eu_fft_pkg.sv @ROOT@/rtl/ang/eu_ang_pkg.sv gold.sv gate.sv miter.sv --top miter
prep -flatten -top miter

[files]
gold.sv
gate.sv
miter.sv
