-F ../tb_helpers/tb_units.f
alm_rr_tb.sv
