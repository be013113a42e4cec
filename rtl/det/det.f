rtl/det/eu_det_pkg.sv
rtl/det/eu_det_snap.sv
rtl/det/eu_det_hold.sv
rtl/det/eu_det_share.sv
rtl/det/eu_det_bfp.sv
rtl/det/eu_det_fold.sv
rtl/det/eu_det.sv
