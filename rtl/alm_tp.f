tp/alm_tp_twiddle.sv
tp/alm_tp_butterfly.sv
tp/alm_tp_sequencer.sv
tp/alm_tp_address.sv
tp/alm_tp_engine.sv
tp/alm_tp_locate.sv
tp/alm_tp_input.sv
tp/alm_tp_buffers.sv
tp/alm_tp_output.sv
tp/alm_tp_deprecode.sv
