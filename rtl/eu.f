+incdir+rtl/common
rtl/eu_pkg.sv
rtl/common/eu_math_pkg.sv
rtl/common/eu_bfp_pkg.sv
rtl/common/eu_ram_1rw.sv
rtl/common/eu_ram_1r1w.sv
rtl/common/eu_fifo.sv
rtl/common/eu_skid.sv
rtl/common/eu_rr_arb.sv
-f rtl/job/job.f
-f rtl/rd/rd.f
-f rtl/wr/wr.f
-f rtl/ct/ct.f
-f rtl/fft/fft.f
-f rtl/nci/nci.f
-f rtl/cfe/cfe.f
-f rtl/thr/thr.f
-f rtl/pk/pk.f
-f rtl/det/det.f
-f rtl/ang/ang.f
-f rtl/cm/cm.f
-f rtl/dar/dar.f
rtl/eu_top.sv
