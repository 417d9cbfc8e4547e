-F ../tb_helpers/tb_units.f
alm_axi_wr_mux_tb.sv
