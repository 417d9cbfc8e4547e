common/alm_pkg.sv
tp/alm_tp_pkg.sv
tp/alm_tp_table_pkg.sv
tp/alm_tp_digits_pkg.sv
ldpc/alm_ldpc_table_pkg.sv
ldpc/alm_ldpc_pkg.sv
out/alm_out_pkg.sv
common/alm_stream_if.sv
common/alm_slot_if.sv
common/alm_slot_rd_if.sv
common/alm_slot_view_if.sv
common/alm_flag_if.sv
common/alm_retire_if.sv
common/alm_packet_done_if.sv
common/alm_harq_if.sv
common/alm_cbb_col_if.sv
common/alm_readout_if.sv
common/alm_axi_rd_if.sv
common/alm_axi_wr_if.sv
common/alm_fifo.sv
common/alm_skid.sv
common/alm_axi_resp_slice.sv
common/alm_seq_div.sv
common/alm_ram_1rw.sv
common/alm_ram_1r1w.sv
