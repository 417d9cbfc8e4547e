alm_tp_wrap_tb.sv
