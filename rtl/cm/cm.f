rtl/cm/eu_cm_queue.sv
rtl/cm/eu_cm_upd.sv
rtl/cm/eu_cm_wr.sv
rtl/cm/eu_cm.sv
