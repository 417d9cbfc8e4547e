-F ../tb_helpers/tb_units.f
alm_tp_deprecode_tb.sv
