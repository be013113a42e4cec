# eu_rr_arb with the read engine's five clients and the write engine's four.
# Unbounded proofs.
#
# Assumptions:
#   rst_ni is low in the first cycle. Afterwards it, the requests and advance
#   are free: requests may rise and drop in any cycle.

[tasks]
five
four

[options]
mode prove

[engines]
abc pdr

[script]
five: read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common -G Clients=5 --top fv_arb @RTL@/common/eu_rr_arb.sv @DV@/eu_rr_arb_sva.sv @DV@/fv_arb.sv
four: read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common -G Clients=4 --top fv_arb @RTL@/common/eu_rr_arb.sv @DV@/eu_rr_arb_sva.sv @DV@/fv_arb.sv
prep -top fv_arb
