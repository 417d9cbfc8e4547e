# asserts: 19
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL_INVARIANTS --top alm_uci_out_formal alm_pkg.sv alm_slot_if.sv alm_slot_rd_if.sv alm_stream_if.sv alm_axi_wr_if.sv alm_skid.sv alm_fifo.sv alm_ram_1r1w.sv alm_uci_segments.sv alm_uci_issue.sv alm_uci_out.sv alm_uci_out_formal.sv
prep -top alm_uci_out_formal

[files]
../rtl/common/alm_pkg.sv
../rtl/common/alm_slot_if.sv
../rtl/common/alm_slot_rd_if.sv
../rtl/common/alm_stream_if.sv
../rtl/common/alm_axi_wr_if.sv
../rtl/common/alm_skid.sv
../rtl/common/alm_fifo.sv
../rtl/common/alm_ram_1r1w.sv
../rtl/out/alm_uci_segments.sv
../rtl/out/alm_uci_issue.sv
../rtl/out/alm_uci_out.sv
alm_uci_out_formal.sv
