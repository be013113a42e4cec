# eu_nci with free RAM read data and a free borrower on the lent banks.
#
# Assumptions:
#   rst_ni is low in the first cycle only, and loan_i is low with it.
#   The job, the Doppler pass inputs and the power-map write side are free.
#   CFAR decisions come only while busy_o is high, as eu_cfe answers only
#   the lines that the sweep has sent.
#   loan_i rises only while busy_o is low, as eu_job raises it in the range
#   pass after the Doppler pass has completed, and while it is high neither
#   start_i nor in_valid_i is raised. The borrower's requests are free.
#   The RAMs are cut out, so their read data is free in every cycle.
#
# LoanBanks is 32, so every bank is lent and nci_loan checks each of them,
# during the loan for no own user and outside it for no borrower request.
#
# banks is proved by k-induction, where abc pdr stalls. Its base case runs
# 14 cycles from reset, which is enough to reach each planted fault of the
# bank checks.

[tasks]
loan
banks

[options]
mode prove
banks: depth 14

[engines]
loan: abc pdr
banks: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --blackboxed-module eu_ram_1rw --top fv_nci @RTL@/eu_pkg.sv @RTL@/nci/eu_nci_pkg.sv @RTL@/common/eu_ram_1rw.sv @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @RTL@/common/eu_skid.sv @RTL@/nci/eu_nci_acc.sv @RTL@/nci/eu_nci_sweep.sv @RTL@/nci/eu_nci_wout.sv @RTL@/nci/eu_nci.sv @DV@/eu_nci_sva.sv @DV@/fv_nci.sv
hierarchy -top fv_nci
cutpoint -blackbox
prep -top fv_nci
loan: chformal -assert -remove c:* c:*.nci_loan %d
banks: chformal -assert -remove c:* c:*.nci_banks %d
memory_map
opt_clean
