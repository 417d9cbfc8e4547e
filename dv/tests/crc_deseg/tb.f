alm_crc_deseg_tb.sv
