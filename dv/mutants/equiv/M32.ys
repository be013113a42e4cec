# Only assertion logic changes, so the synthesis view must be unchanged. The
# netlists match structure for structure, so equiv_struct and equiv_simple
# settle every cell and no induction is needed.
read_slang --unroll-limit=100000 -D SYNTHESIS -I @ROOT@/rtl/common @ROOT@/rtl/eu_pkg.sv @ROOT@/rtl/common/eu_fifo.sv @ROOT@/rtl/common/eu_ram_1r1w.sv @ROOT@/rtl/common/eu_ram_1rw.sv @ROOT@/rtl/common/eu_rr_arb.sv @ROOT@/rtl/common/eu_skid.sv @ROOT@/rtl/cfe/eu_cfe_list.sv @ROOT@/rtl/cfe/eu_cfe_rank.sv @ROOT@/rtl/cfe/eu_cfe.sv --top eu_cfe
prep -flatten -top eu_cfe
opt_clean -purge
rename eu_cfe gold
design -stash gold

read_slang --unroll-limit=100000 -D SYNTHESIS -I @GATE@/rtl/common @GATE@/rtl/eu_pkg.sv @GATE@/rtl/common/eu_fifo.sv @GATE@/rtl/common/eu_ram_1r1w.sv @GATE@/rtl/common/eu_ram_1rw.sv @GATE@/rtl/common/eu_rr_arb.sv @GATE@/rtl/common/eu_skid.sv @GATE@/rtl/cfe/eu_cfe_list.sv @GATE@/rtl/cfe/eu_cfe_rank.sv @GATE@/rtl/cfe/eu_cfe.sv --top eu_cfe
prep -flatten -top eu_cfe
opt_clean -purge
rename eu_cfe gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_status -assert
