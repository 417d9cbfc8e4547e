# asserts: 69
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top alm_dec_order_formal alm_pkg.sv alm_ldpc_table_pkg.sv alm_ldpc_pkg.sv alm_out_pkg.sv alm_stream_if.sv alm_slot_rd_if.sv alm_slot_view_if.sv alm_cbb_col_if.sv alm_readout_if.sv alm_fifo.sv alm_dec_dispatch.sv alm_crc_check.sv alm_deseg_order.sv alm_deseg_unpack.sv alm_crc_deseg.sv alm_dec_order_formal.sv
prep -top alm_dec_order_formal
flatten
memory_map
splitcells
splitnets -driver
opt_clean

[files]
../rtl/common/alm_pkg.sv
../rtl/ldpc/alm_ldpc_table_pkg.sv
../rtl/ldpc/alm_ldpc_pkg.sv
../rtl/out/alm_out_pkg.sv
../rtl/common/alm_stream_if.sv
../rtl/common/alm_slot_rd_if.sv
../rtl/common/alm_slot_view_if.sv
../rtl/common/alm_cbb_col_if.sv
../rtl/common/alm_readout_if.sv
../rtl/common/alm_fifo.sv
../rtl/ldpc/alm_dec_dispatch.sv
../rtl/out/alm_crc_check.sv
../rtl/out/alm_deseg_order.sv
../rtl/out/alm_deseg_unpack.sv
../rtl/out/alm_crc_deseg.sv
alm_dec_order_formal.sv
