# eu_fifo at 2 bits by 3 words in flops and by 5 words in the RAM wrapper
# (FlopLimit 0). Unbounded proofs.
#
# Assumptions:
#   rst_ni is low in the first cycle. Afterwards it and every input are free,
#   so resets in mid-traffic are covered.
#   RAM contents start unknown, as after power-up.

[tasks]
flop
ram

[options]
mode prove

[engines]
abc pdr

[script]
flop: read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common -G Depth=3 -G FlopLimit=4096 --top fv_fifo @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @DV@/eu_fifo_sva.sv @DV@/fv_fifo.sv
ram: read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common -G Depth=5 -G FlopLimit=0 --top fv_fifo @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @DV@/eu_fifo_sva.sv @DV@/fv_fifo.sv
prep -top fv_fifo
memory_map
opt_clean
