# asserts: 81
# limit: 900
[options]
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang --top alm_tp_deprecode_formal alm_pkg.sv alm_tp_pkg.sv alm_tp_table_pkg.sv alm_tp_digits_pkg.sv alm_stream_if.sv alm_slot_rd_if.sv alm_slot_view_if.sv alm_flag_if.sv alm_fifo.sv alm_tp_engine_env.sv alm_tp_locate.sv alm_tp_input.sv alm_tp_buffers.sv alm_tp_output.sv alm_tp_deprecode.sv alm_tp_deprecode_formal.sv
prep -top alm_tp_deprecode_formal
flatten
cutpoint -blackbox
memory_map
opt
opt_clean

[files]
../rtl/common/alm_pkg.sv
../rtl/tp/alm_tp_pkg.sv
../rtl/tp/alm_tp_table_pkg.sv
../rtl/tp/alm_tp_digits_pkg.sv
../rtl/common/alm_stream_if.sv
../rtl/common/alm_slot_rd_if.sv
../rtl/common/alm_slot_view_if.sv
../rtl/common/alm_flag_if.sv
../rtl/common/alm_fifo.sv
alm_tp_engine_env.sv
../rtl/tp/alm_tp_locate.sv
../rtl/tp/alm_tp_input.sv
../rtl/tp/alm_tp_buffers.sv
../rtl/tp/alm_tp_output.sv
../rtl/tp/alm_tp_deprecode.sv
alm_tp_deprecode_formal.sv
