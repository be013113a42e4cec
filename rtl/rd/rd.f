rtl/rd/eu_rd_gen.sv
rtl/rd/eu_rd_pack.sv
rtl/rd/eu_rd.sv
