common/alm_fifo.sv
