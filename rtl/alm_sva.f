common/alm_fifo_sva.sv
common/alm_common_bind.sv
