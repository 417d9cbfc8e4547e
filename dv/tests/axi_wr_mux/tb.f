alm_axi_wr_mux_tb.sv
