# eu_det_share with its bound checker, a read engine that returns the beats
# of the gather client in command order, and free requesters.
#
# Assumptions:
#   rst_ni is low in the first cycle only.
#   Outside a flush a beat arrives only while a command is owed, and a flush
#   discards every command owed, as eu_job holds it until eu_rd is idle.
#   Everything else is free: both requesters and their commands, the select,
#   the channel count, eu_rd's readiness, reservations, beat counts, last
#   and error bits, and flush_i in any cycle and for any length.
#
# route proves share_cmd_source, share_beat_owner, share_no_stray and
# share_owed_bound by k-induction with share_lemma (fv_share.sv), which ties
# the checker's owners to eu_det_share's owner queue. route_bmc runs the
# same properties without the lemma from reset, for the planted faults.

[tasks]
route
route_bmc

[options]
mode prove
depth 3
route_bmc: mode bmc
route_bmc: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --top fv_share @RTL@/eu_pkg.sv @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @RTL@/det/eu_det_share.sv @DV@/eu_det_share_sva.sv @DV@/fv_share.sv
prep -top fv_share
route_bmc: chformal -assert -remove c:share_lemma
memory_map
opt_clean
