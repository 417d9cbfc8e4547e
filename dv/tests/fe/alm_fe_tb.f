alm_fe_tb.sv
