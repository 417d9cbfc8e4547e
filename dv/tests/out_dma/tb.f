-F ../tb_helpers/tb_units.f
alm_out_dma_tb.sv
