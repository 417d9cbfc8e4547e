-F ../tb_helpers/tb_units.f
alm_fe_tb.sv
