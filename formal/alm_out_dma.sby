# asserts: 3
[options]
mode bmc
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang --top alm_out_dma_formal alm_pkg.sv alm_slot_if.sv alm_slot_rd_if.sv alm_slot_view_if.sv alm_stream_if.sv alm_axi_wr_if.sv alm_retire_if.sv alm_fifo.sv alm_out_record.sv alm_out_dma.sv alm_out_dma_formal.sv
prep -top alm_out_dma_formal

[files]
../rtl/common/alm_pkg.sv
../rtl/common/alm_slot_if.sv
../rtl/common/alm_slot_rd_if.sv
../rtl/common/alm_slot_view_if.sv
../rtl/common/alm_stream_if.sv
../rtl/common/alm_axi_wr_if.sv
../rtl/common/alm_retire_if.sv
../rtl/common/alm_fifo.sv
../rtl/out/alm_out_record.sv
../rtl/out/alm_out_dma.sv
alm_out_dma_formal.sv
