alm_axi_rd_mux_tb.sv
