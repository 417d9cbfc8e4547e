fe/alm_layer_demap.sv
fe/alm_soft_demap.sv
fe/alm_descrambler_ladder_pkg.sv
fe/alm_descrambler.sv
fe/alm_uci_demux.sv
fe/alm_cb_split.sv
fe/alm_uci_map.sv
