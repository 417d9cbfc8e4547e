alm_rr_tb.sv
