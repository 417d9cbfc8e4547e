rr/alm_cbb_fill_if.sv
rr/alm_cbb_rmw_if.sv
rr/alm_cbb_drain_if.sv
rr/alm_rr_pkg.sv
rr/alm_rr_row_start.sv
rr/alm_rr_row.sv
rr/alm_rr_bank.sv
rr/alm_rr_input.sv
rr/alm_rate_recover.sv
rr/alm_cb_buffer.sv
rr/alm_sb_pack.sv
rr/alm_sb_unpack.sv
rr/alm_harq_prefetch.sv
rr/alm_harq_writeback.sv
rr/alm_harq_mgr.sv
rr/alm_rr.sv
