+incdir+common
common/alm_fifo_sva.sv
common/alm_skid_sva.sv
common/alm_axi_resp_slice_sva.sv
common/alm_seq_div_sva.sv
common/alm_ram_1rw_sva.sv
common/alm_ram_1r1w_sva.sv
common/alm_common_bind.sv
job/alm_job_slots_sva.sv
job/alm_job_ctrl_sva.sv
job/alm_job_setup_sva.sv
job/alm_harq_table_sva.sv
job/alm_uci_setup_sva.sv
job/alm_axi_rd_mux_sva.sv
job/alm_axi_wr_mux_sva.sv
job/alm_job_bind.sv
out/alm_crc_deseg_sva.sv
out/alm_deseg_order_sva.sv
out/alm_out_dma_sva.sv
out/alm_uci_out_sva.sv
out/alm_uci_segments_sva.sv
out/alm_uci_issue_sva.sv
out/alm_out_bind.sv
rr/alm_cb_buffer_sva.sv
rr/alm_rate_recover_sva.sv
rr/alm_rr_input_sva.sv
rr/alm_rr_row_start_sva.sv
rr/alm_rr_row_sva.sv
rr/alm_rr_bank_sva.sv
rr/alm_sb_pack_sva.sv
rr/alm_sb_unpack_sva.sv
rr/alm_harq_prefetch_sva.sv
rr/alm_harq_writeback_sva.sv
rr/alm_harq_mgr_sva.sv
rr/alm_rr_bind.sv
fe/alm_layer_demap_sva.sv
fe/alm_soft_demap_sva.sv
fe/alm_descrambler_sva.sv
fe/alm_uci_demux_sva.sv
fe/alm_cb_split_sva.sv
fe/alm_uci_map_sva.sv
fe/alm_fe_bind.sv
ldpc/alm_ldpc_seq_sva.sv
ldpc/alm_ldpc_dp_sva.sv
ldpc/alm_dec_dispatch_sva.sv
ldpc/alm_dec_order_sva.sv
ldpc/alm_ldpc_bind.sv
tp/alm_tp_butterfly_sva.sv
tp/alm_tp_engine_sva.sv
tp/alm_tp_deprecode_sva.sv
tp/alm_tp_bind.sv
