alm_descrambler_tb.sv
