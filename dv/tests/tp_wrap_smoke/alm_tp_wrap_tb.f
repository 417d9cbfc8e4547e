alm_tp_engine_stub.sv
alm_tp_wrap_tb.sv
