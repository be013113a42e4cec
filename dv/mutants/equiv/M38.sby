# Unbounded proof by induction that both copies drive the same bank
# requests, commands and beats after reset, the write enable of a bank
# without a request aside. The state equalities in M38.sv are 1-inductive.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/eu_pkg.sv gold.sv gate.sv miter.sv --top miter
prep -flatten -top miter

[files]
gold.sv
gate.sv
miter.sv
