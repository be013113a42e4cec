# eu_wr with 2 bursts outstanding (MaxOutstanding) and its 64-beat write-data FIFO.
# Each task keeps the assertions of one property group and removes the rest,
# so the solver sees only their cone.
#
# Assumptions:
#   rst_ni is low in the first cycle only, as the AXI subordinate is reset
#   with the block.
#   A client command has a 16-byte aligned address below 16 KB (the split
#   uses the low 12 bits, and the carry above them is kept) and 1 to 64
#   beats, and stays valid and unchanged until accepted, except that a flush
#   may withdraw it. Client beats and their data are free. flush_i is free
#   except that, once raised, it is held until idle_o is high, as eu_job
#   holds it until every unit is idle.
#   The subordinate gives a response only for a burst whose address and last
#   W beat it has taken, one per burst in issue order (one ID). awready_i,
#   wready_i, bvalid_i within that rule and bresp_i are free.

[tasks]
shape
client
split
wdata
ack
flush

[options]
mode bmc
shape: depth 12
client: depth 10
split: depth 10
wdata: depth 12
ack: depth 12
flush: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --top fv_wr @RTL@/eu_pkg.sv @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @RTL@/common/eu_rr_arb.sv @RTL@/wr/eu_wr.sv @DV@/eu_wr_sva.sv @DV@/fv_wr.sv
prep -top fv_wr
shape: chformal -assert -remove c:* c:*.wr_shape %d
client: chformal -assert -remove c:* c:*.wr_data_first %d c:*.wr_client %d
split: chformal -assert -remove c:* c:*.wr_split %d
wdata: chformal -assert -remove c:* c:*.wr_w_issued %d c:*.wr_w_flow %d
ack: chformal -assert -remove c:* c:*.wr_ack %d
flush: chformal -assert -remove c:* c:*.wr_flush_stop %d c:*.wr_flush_drain %d
# The W data and strobes are not checked, so their storage is cut away
memory_map
opt_clean
