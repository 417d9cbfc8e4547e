alm_ldpc_tb.sv
