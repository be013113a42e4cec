# eu_cm with its prefetch queue and map writer, free map reads, cells and
# write engine, and the lent banks modelled at the tracked words.
#
# Assumptions:
#   rst_ni is low in the first cycle only.
#   The range pass rises with start_i and falls only while busy_o is low.
#   eu_job raises rng_start and the range pass in the same cycle, and ends
#   the pass when it leaves the range drain, whose wr_idle_i is eu_wr's idle
#   with eu_cm idle, or a flush, which waits for every unit to be idle. No
#   reservation, read data or map cell can then make eu_cm busy again.
#   cfg_i changes only outside the range pass and while eu_cm is idle,
#   because it is the job's shadow configuration, and CM_INIT comes only
#   with CM_EN, as eu_job decodes it. The proof is at small sizes: rows of
#   1 to 9 map words and 1 to 4 rows.
#   Reservations are of whole words, 1 to 63, the range of the field,
#   where eu_rd reserves at most 32 (one burst). Read data comes
#   only in the range pass, one or two words a beat in the low lanes first,
#   and never more words than were reserved since the start, except during
#   a flush, as eu_rd realigns, keeps a client's data within its reservation
#   and discards outstanding data in a flush.
#   Cells, the threshold side and eu_wr's readiness and acknowledgements
#   are free.
#   Each lent bank returns, in the cycle after a read, the last word
#   written at that row. eu_cm_sva assumes this at its tracked words only.
#
# The tracked words and bits are free constants of eu_cm_sva, so each
# property holds for every word and bit.
#
# queue, wr and loan are proved by k-induction (depth 6) with the lemmas of
# fv_cm.sv, which are proved with them. A planted fault usually breaks a
# lemma first, in the base case or in induction, so the fault runs use
# queue_bmc, wr_bmc and loan_bmc instead, bounded runs from reset of the
# properties alone (24, 20 and 20 cycles), which show each property
# failing. They are not proofs and are not in make formal. The queue's
# credit fault shows at cycle 20, because the queue must first fill.

[tasks]
queue
wr
loan
queue_bmc
wr_bmc
loan_bmc

[options]
mode prove
depth 6
queue_bmc: mode bmc
queue_bmc: depth 24
wr_bmc: mode bmc
wr_bmc: depth 20
loan_bmc: mode bmc
loan_bmc: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --top fv_cm @RTL@/eu_pkg.sv @RTL@/cm/eu_cm_queue.sv @RTL@/cm/eu_cm_upd.sv @RTL@/cm/eu_cm_wr.sv @RTL@/cm/eu_cm.sv @DV@/eu_cm_sva.sv @DV@/fv_cm.sv
prep -top fv_cm
queue: chformal -assert -remove c:* c:*.cm_queue_order c:*.cm_queue_credit c:*.cm_queue_banks c:cm_queue_lemma* %u %u %u %d
wr: chformal -assert -remove c:* c:*.cm_wr_order c:*.cm_wr_credit c:*.cm_wr_banks c:cm_wr_lemma* %u %u %u %d
loan: chformal -assert -remove c:* c:*.cm_loan c:cm_loan_lemma %u %d
queue_bmc: chformal -assert -remove c:* c:*.cm_queue_order c:*.cm_queue_credit c:*.cm_queue_banks %u %u %d
wr_bmc: chformal -assert -remove c:* c:*.cm_wr_order c:*.cm_wr_credit c:*.cm_wr_banks %u %u %d
loan_bmc: chformal -assert -remove c:* c:*.cm_loan %d
memory_map
opt_clean
