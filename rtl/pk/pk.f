rtl/pk/eu_pk_feed.sv
rtl/pk/eu_pk_peak.sv
rtl/pk/eu_pk.sv
