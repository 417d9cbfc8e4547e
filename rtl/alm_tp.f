tp/alm_tp_pkg.sv
tp/alm_tp_table_pkg.sv
