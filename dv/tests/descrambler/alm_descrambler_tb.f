-F ../tb_helpers/tb_units.f
alm_descrambler_tb.sv
