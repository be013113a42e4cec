# eu_top with every unit cut out, so that the requests and read data of
# every borrower and of eu_nci's loan port are free.
#
# Assumptions:
#   rst_ni is low in the first cycle only. Everything else is free.
#
# The borrowers' requests meet only in eu_top's glue, so the proof covers
# every value they can take. Whether each borrower keeps its requests
# inside the loan is proved for eu_ang by ang_loan and for eu_cm by
# cm_loan. eu_det's snapshot holds are checked in simulation only
# (loan_borrowers and eu_loan_check's loan_outside).

[tasks]
owner

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --blackboxed-module eu_job --blackboxed-module eu_rd --blackboxed-module eu_wr --blackboxed-module eu_ct --blackboxed-module eu_fft --blackboxed-module eu_nci --blackboxed-module eu_cfe --blackboxed-module eu_cm --blackboxed-module eu_thr --blackboxed-module eu_pk --blackboxed-module eu_det --blackboxed-module eu_ang --top fv_loan @RTL@/eu_pkg.sv @RTL@/common/eu_math_pkg.sv @RTL@/common/eu_ram_1rw.sv @RTL@/common/eu_ram_1r1w.sv @RTL@/common/eu_fifo.sv @RTL@/common/eu_skid.sv @RTL@/common/eu_rr_arb.sv @RTL@/job/eu_job_regs.sv @RTL@/job/eu_job.sv @RTL@/rd/eu_rd_gen.sv @RTL@/rd/eu_rd_pack.sv @RTL@/rd/eu_rd.sv @RTL@/wr/eu_wr.sv @RTL@/ct/eu_ct_pkg.sv @RTL@/ct/eu_ct_perm.sv @RTL@/ct/eu_ct_store.sv @RTL@/ct/eu_ct.sv @RTL@/fft/eu_fft_pkg.sv @RTL@/fft/eu_fft_twiddle.sv @RTL@/fft/eu_fft_bfly.sv @RTL@/fft/eu_fft_commutator.sv @RTL@/fft/eu_fft_window.sv @RTL@/fft/eu_fft_dcw.sv @RTL@/fft/eu_fft.sv @RTL@/nci/eu_nci_pkg.sv @RTL@/nci/eu_nci_acc.sv @RTL@/nci/eu_nci_sweep.sv @RTL@/nci/eu_nci_wout.sv @RTL@/nci/eu_nci.sv @RTL@/cfe/eu_cfe_list.sv @RTL@/cfe/eu_cfe_rank.sv @RTL@/cfe/eu_cfe.sv @RTL@/thr/eu_thr.sv @RTL@/pk/eu_pk_feed.sv @RTL@/pk/eu_pk_peak.sv @RTL@/pk/eu_pk.sv @RTL@/det/eu_det_pkg.sv @RTL@/det/eu_det_snap.sv @RTL@/det/eu_det_hold.sv @RTL@/det/eu_det.sv @RTL@/ang/eu_ang_pkg.sv @RTL@/ang/eu_ang_in.sv @RTL@/ang/eu_ang_twiddle.sv @RTL@/ang/eu_ang_bfly.sv @RTL@/ang/eu_ang_pow.sv @RTL@/ang/eu_ang_lq.sv @RTL@/ang/eu_ang_eng.sv @RTL@/ang/eu_ang.sv @RTL@/cm/eu_cm_queue.sv @RTL@/cm/eu_cm_upd.sv @RTL@/cm/eu_cm_wr.sv @RTL@/cm/eu_cm.sv @RTL@/eu_top.sv @DV@/eu_loan_sva.sv @DV@/fv_loan.sv
hierarchy -top fv_loan
cutpoint -blackbox
prep -top fv_loan
memory_map
opt_clean
