-F ../tb_helpers/tb_units.f
alm_ldpc_tb.sv
