-F ../tb_helpers/tb_units.f
alm_crc_deseg_tb.sv
