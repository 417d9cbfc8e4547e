tp/alm_tp_pkg.sv
tp/alm_tp_table_pkg.sv
tp/alm_tp_twiddle.sv
tp/alm_tp_butterfly.sv
tp/alm_tp_sequencer.sv
tp/alm_tp_address.sv
tp/alm_tp_engine.sv
