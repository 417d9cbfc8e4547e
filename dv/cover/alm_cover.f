alm_unit_cover.sv
alm_top_cover.sv
alm_sb_cover.sv
alm_tp_cover.sv
