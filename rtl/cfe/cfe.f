rtl/cfe/eu_cfe_list.sv
rtl/cfe/eu_cfe_rank.sv
rtl/cfe/eu_cfe.sv
