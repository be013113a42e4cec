rtl/thr/eu_thr.sv
