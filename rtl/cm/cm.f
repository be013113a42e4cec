rtl/cm/eu_cm.sv
