# eu_rd with 2 bursts outstanding (MaxOutstanding) and its five clients.
# Each task keeps the assertions of one property group and removes the rest.
#
# Assumptions:
#   rst_ni is low in the first cycle only, as the AXI subordinate is reset
#   with the block.
#   A client command has a word-aligned address below 16 KB (the page walk
#   uses the low 12 bits, and the carry above them is kept), 1 to 2,048
#   elements per run and at least one run in each dimension, and stays valid
#   and unchanged until accepted, except that a flush may withdraw it.
#   Reservation readiness, read data and responses are free. flush_i is free
#   except that, once raised, it is held until idle_o is high, as eu_job
#   holds it until every unit is idle.
#   The subordinate answers each address it has taken, in order (one ID),
#   with exactly arlen + 1 beats, RLAST on the last. arready_i and rvalid_i
#   within that rule are free.

[tasks]
outstanding
route
flush

[options]
mode bmc
outstanding: depth 16
route: depth 12
flush: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --top fv_rd @RTL@/eu_pkg.sv @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @RTL@/common/eu_rr_arb.sv @RTL@/rd/eu_rd_gen.sv @RTL@/rd/eu_rd_pack.sv @RTL@/rd/eu_rd.sv @DV@/eu_rd_sva.sv @DV@/fv_rd.sv
prep -top fv_rd
outstanding: chformal -assert -remove c:* c:*.rd_outstanding %d
route: chformal -assert -remove c:* c:*.rd_route %d
flush: chformal -assert -remove c:* c:*.rd_flush_stop %d c:*.rd_flush_drain %d
memory_map
opt_clean
