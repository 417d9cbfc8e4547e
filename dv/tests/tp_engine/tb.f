alm_tp_engine_tb.sv
