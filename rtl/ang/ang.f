rtl/ang/eu_ang_pkg.sv
rtl/ang/eu_ang_in.sv
rtl/ang/eu_ang_twiddle.sv
rtl/ang/eu_ang_bfly.sv
rtl/ang/eu_ang_pow.sv
rtl/ang/eu_ang_lq.sv
rtl/ang/eu_ang_eng.sv
rtl/ang/eu_ang.sv
