tp/alm_tp_pkg.sv
