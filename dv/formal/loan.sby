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
read_slang -D FORMAL -D SYNTHESIS -I @RTL@/common --blackboxed-module eu_job --blackboxed-module eu_rd --blackboxed-module eu_wr --blackboxed-module eu_ct --blackboxed-module eu_fft --blackboxed-module eu_nci --blackboxed-module eu_cfe --blackboxed-module eu_cm --blackboxed-module eu_thr --blackboxed-module eu_pk --blackboxed-module eu_det --blackboxed-module eu_ang --top fv_loan @RTL_FILES@ @DV@/eu_loan_sva.sv @DV@/fv_loan.sv
hierarchy -top fv_loan
cutpoint -blackbox
prep -top fv_loan
memory_map
opt_clean
