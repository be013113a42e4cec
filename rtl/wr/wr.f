rtl/wr/eu_wr.sv
