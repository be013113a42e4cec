# eu_dar with its bound checker, a read engine that returns one beat per
# command in order, and free records, beat data and result readiness.
#
# Assumptions:
#   rst_ni is low in the first cycle only.
#   cfg_i passes validation with DAR_EN and changes only while eu_dar is
#   idle with no beat owed, as the job's shadow configuration does. The
#   proof is at small sizes: DAR_FOLDS of 1 or 2 (H of 2 or 4).
#   A record stays valid and unchanged until taken, except that a flush may
#   withdraw it, and its bin lies in B's line.
#   Each command returns exactly one beat with its cells in the low lanes
#   and RLAST set, in command order, as eu_rd gathers at most three cells
#   into one beat. A flush discards the beats still owed, and during a flush
#   beats are free. Beat data, error bits, command and result readiness and
#   flush_i are free.
#
# order checks eu_dar_sva's own scoring of the returned cells against every
# result (dar_result_order), that a scored record's result is offered
# (dar_result_in_time) and the record and command counts, bounded from reset.

[tasks]
order

[options]
mode bmc
depth 60

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --top fv_dar @RTL@/eu_pkg.sv @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @RTL@/dar/eu_dar_cmd.sv @RTL@/dar/eu_dar_score.sv @RTL@/dar/eu_dar.sv @DV@/eu_dar_sva.sv @DV@/fv_dar.sv
prep -top fv_dar
memory_map
opt_clean
