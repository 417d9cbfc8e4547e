-F ../tb_helpers/tb_units.f
../../../rtl/job/alm_axi_wr_mux.sv
alm_uci_out_tb.sv
