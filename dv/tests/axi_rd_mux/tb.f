-F ../tb_helpers/tb_units.f
alm_axi_rd_mux_tb.sv
