alm_uci_map_tb.sv
