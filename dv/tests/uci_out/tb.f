-F ../tb_helpers/tb_units.f
alm_uci_out_tb.sv
