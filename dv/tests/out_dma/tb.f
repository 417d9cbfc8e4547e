alm_out_dma_tb.sv
