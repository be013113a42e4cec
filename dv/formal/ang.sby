# eu_ang with free table reads, gathered elements, bank read data and result
# readiness.
#
# Assumptions:
#   rst_ni is low in the first cycle only, and loan_i is low with it.
#   The angle fields of the job are legal (section 14 of the specification)
#   and fixed, with A_LOG2 at most ALog2Max and ROWS at most RowsMax.
#   start_i comes only with loan_i high, as eu_job starts the angle pass
#   with the loan, and loan_i falls only when busy_o is low in that cycle
#   and in the one before. Gathered elements, table reservations and table
#   data come only while loan_i is high, as the gather runs in the range
#   pass and eu_rd is idle when the loan ends. flush_i and the other inputs
#   are free.
#   The twiddle ROM is the real one; bank read data is free.
#
# Both tasks are proved by k-induction with a helper lemma, ang_loan_idle
# of fv_ang.sv for loan and eng_counts of eu_ang_eng_sva.sv for banks, each
# proved with its property. abc pdr alone took from about a minute to past
# the 20-minute limit on loan, and several minutes on banks, depending on
# the load of the machine. The base case runs 10 cycles from reset. That
# reaches a loan fault, but not the engine's first butterfly, which comes
# after the 256-cycle grid clear, so banks also runs abc pdr, which finds
# the counterexample of a planted engine fault.

[tasks]
loan
banks

[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla
banks: abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --top fv_ang @RTL@/eu_pkg.sv @RTL@/common/eu_math_pkg.sv @RTL@/fft/eu_fft_pkg.sv @RTL@/fft/eu_fft_twiddle.sv @RTL@/ang/eu_ang_pkg.sv @RTL@/ang/eu_ang_in.sv @RTL@/ang/eu_ang_twiddle.sv @RTL@/ang/eu_ang_bfly.sv @RTL@/ang/eu_ang_pow.sv @RTL@/ang/eu_ang_lq.sv @RTL@/ang/eu_ang_eng.sv @RTL@/ang/eu_ang.sv @DV@/eu_ang_sva.sv @DV@/eu_ang_eng_sva.sv @DV@/fv_ang.sv
prep -top fv_ang
loan: chformal -assert -remove c:* c:*.ang_loan c:ang_loan_idle %u %d
banks: chformal -assert -remove c:* c:*.eng_banks c:*.eng_counts %u %d
memory_map
opt_clean
