alm_unit_cover.sv
alm_top_cover.sv
