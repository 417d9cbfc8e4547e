alm_tp_butterfly_tb.sv
