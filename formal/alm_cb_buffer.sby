# asserts: 12
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D ALM_P=32 --top alm_cb_buffer_formal alm_pkg.sv alm_cbb_fill_if.sv alm_cbb_rmw_if.sv alm_cbb_drain_if.sv alm_cbb_col_if.sv alm_cb_buffer.sv alm_cb_buffer_formal.sv
prep -top alm_cb_buffer_formal

[files]
../rtl/common/alm_pkg.sv
../rtl/rr/alm_cbb_fill_if.sv
../rtl/rr/alm_cbb_rmw_if.sv
../rtl/rr/alm_cbb_drain_if.sv
../rtl/common/alm_cbb_col_if.sv
../rtl/rr/alm_cb_buffer.sv
alm_cb_buffer_formal.sv
