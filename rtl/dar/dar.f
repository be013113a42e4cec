rtl/dar/eu_dar_cmd.sv
rtl/dar/eu_dar_score.sv
rtl/dar/eu_dar.sv
