# eu_dar with its bound checker, a read engine that returns one beat per
# command in order, and free records, beat data and result readiness.
#
# Assumptions:
#   rst_ni is low in the first cycle only.
#   cfg_i is one job's shadow configuration with DAR_EN, constant after
#   reset, and passes validation. Sizes are small: DAR_FOLDS of
#   1 or 2 (H of 2 or 4) and powers of 0 to 3 in every returned cell.
#   A record stays valid and unchanged until taken, except that a flush may
#   withdraw it, and its bin lies in B's line.
#   Each command returns exactly one beat with its cells in the low lanes
#   and RLAST set, in command order, as eu_rd gathers at most three cells
#   into one beat. A flush discards the beats still owed. Beat data, error
#   bits, command and result readiness and flush_i are free.
#
# Abstraction: the hypothesis bin and the step counters of the two
# shift-and-add loops in eu_dar_cmd are cut to free values, so a hypothesis
# may wrap or not and a product may take any number of cycles. Neither
# changes which record a command or a beat belongs to, and without the cut
# every hypothesis costs at least the nine steps of each loop.
#
# order checks that every result equals eu_dar_sva's own scoring of the
# next record's cells, that a scored record's result is offered, that no
# more records are scored than there are result credits, and that nothing
# is left after a flush. issue checks that records, commands and beats
# match: a command and a result only for a record held, H to 2H commands a
# record, a beat only for a command, and a record scored only once its last
# command is out. Both are bounded at 22 cycles from reset, because each
# further cycle costs minutes. reach shows that a flush while beats are
# owed or a record is part scored, followed by the result of a record taken
# after it, fits in those 22 cycles (dar_reach_flush in fv_dar.sv, reached
# at step 21).

[tasks]
order
issue
reach

[options]
mode bmc
depth 22

reach: mode cover
reach: depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --top fv_dar @RTL@/eu_pkg.sv @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @RTL@/dar/eu_dar_cmd.sv @RTL@/dar/eu_dar_score.sv @RTL@/dar/eu_dar.sv @DV@/eu_dar_sva.sv @DV@/fv_dar.sv
prep -top fv_dar
order: chformal -assert -remove c:* c:*.dar_result_order c:*.dar_result_in_time c:*.dar_expect_bounded c:*.dar_quiet_after_flush %u %u %u %d
issue: chformal -assert -remove c:* c:*.dar_result_has_record c:*.dar_command_has_record c:*.dar_commands_per_record c:*.dar_beat_has_command c:*.dar_beats_before_result c:*.dar_busy_while_held c:*.dar_scored_issued c:dar_owed_bound %u %u %u %u %u %u %u %d
reach: chformal -assert -remove
flatten
cutpoint w:u_dut.u_cmd.hyp_bin w:u_dut.u_cmd.walk_step_q w:u_dut.u_cmd.eng_step_q
memory_map
opt_clean
