# asserts: 16
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL_PROGRESS -D FORMAL_GRANT_BOUND=15 --top alm_axi_wr_mux_formal alm_pkg.sv alm_axi_wr_if.sv alm_skid.sv alm_axi_resp_slice.sv alm_axi_wr_mux.sv alm_axi_wr_mux_formal.sv
prep -top alm_axi_wr_mux_formal

[files]
../rtl/common/alm_pkg.sv
../rtl/common/alm_axi_wr_if.sv
../rtl/common/alm_skid.sv
../rtl/common/alm_axi_resp_slice.sv
../rtl/job/alm_axi_wr_mux.sv
alm_axi_wr_mux_formal.sv
