rtl/ct/eu_ct_pkg.sv
rtl/ct/eu_ct_perm.sv
rtl/ct/eu_ct_store.sv
rtl/ct/eu_ct.sv
