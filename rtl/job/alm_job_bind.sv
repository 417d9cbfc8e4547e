// =============================================================================
// alm_job_bind.sv : checker binds for job control and AXI sharing
// =============================================================================

bind alm_job_ctrl alm_job_ctrl_sva u_alm_job_ctrl_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .oldest_slot   (oldest_slot),
    .ready         (slots.ready),
    .lap           (slots.lap),
    .wb_done       (slots.wb_done),
    .slot_ctx      (slot_ctx),
    .param         (slot_view.param),
    .alloc         (alloc),
    .setup_write   (setup_write),
    .fill_req      (harq.fill_req),
    .fill_job      (harq.fill_job),
    .fill_ack      (harq.fill_ack),
    .wb_valid      (harq.wb_valid),
    .wb_job        (harq.wb_job),
    .desc_ar_valid (desc_rd.ar_valid),
    .desc_ar_ready (desc_rd.ar_ready),
    .desc_ar_addr  (desc_rd.ar_addr),
    .desc_ar_len   (desc_rd.ar_len),
    .desc_valid    (desc_valid),
    .uci_write_slot(u_uci_store.write_slot),
    .uci_entry     (u_uci_store.entry)
);

bind alm_job_slots alm_job_slots_sva u_alm_job_slots_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_tag      (alloc_tag),
    .retire_tag     (retire_tag),
    .free_tag       (free_tag),
    .setup_tag      (setup_tag),
    .occupied       (occupied),
    .ready          (ready),
    .lap            (lap),
    .wb_done        (wb_done),
    .freeing        (freeing),
    .param          (param),
    .alloc          (alloc),
    .setup_write    (setup_write),
    .retire_valid   (retire.valid),
    .retire_job     (retire.job),
    .done_valid     (packet_done.valid),
    .done_job       (packet_done.job),
    .fe_flag_valid  (fe_flag.valid),
    .fe_flag_job    (fe_flag.job),
    .harq_flag_valid(harq_flag.valid),
    .harq_flag_job  (harq_flag.job),
    .tp_flag_valid  (tp_flag.valid),
    .tp_flag_job    (tp_flag.job)
);

bind alm_axi_rd_mux alm_axi_rd_mux_sva u_alm_axi_rd_mux_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .desc_ar_valid(desc.ar_valid),
    .desc_ar_ready(desc.ar_ready),
    .desc_ar_addr (desc.ar_addr),
    .desc_ar_len  (desc.ar_len),
    .harq_ar_valid(harq.ar_valid),
    .harq_ar_ready(harq.ar_ready),
    .harq_ar_addr (harq.ar_addr),
    .harq_ar_len  (harq.ar_len),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);

bind alm_axi_wr_mux alm_axi_wr_mux_sva u_alm_axi_wr_mux_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .harq_aw_valid(harq.aw_valid),
    .harq_aw_ready(harq.aw_ready),
    .harq_aw_addr (harq.aw_addr),
    .harq_aw_len  (harq.aw_len),
    .out_aw_valid (out.aw_valid),
    .out_aw_ready (out.aw_ready),
    .out_aw_addr  (out.aw_addr),
    .out_aw_len   (out.aw_len),
    .uci_aw_valid (uci.aw_valid),
    .uci_aw_ready (uci.aw_ready),
    .uci_aw_addr  (uci.aw_addr),
    .uci_aw_len   (uci.aw_len),
    .w_from       (w_from),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);

bind alm_job_setup alm_job_setup_sva u_alm_job_setup_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .desc_valid(desc_valid),
    .desc_ready(desc_ready),
    .desc_words(desc_words),
    .desc_skip (desc_skip),
    .desc      (desc),
    .slot_write(slot_write),
    .slot_param(slot_param),
    .uci_param (uci_param),
    .e1_wide   (e1[LLRS_W-1])
);

bind alm_harq_table alm_harq_table_sva u_alm_harq_table_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .classify_valid   (classify_valid),
    .classify_ctx     (classify_ctx),
    .classify_new_ctx (classify_new_ctx),
    .classify_ndi     (classify_ndi),
    .classify_sb_fmt  (classify_sb_fmt),
    .classify_sb_shift(classify_sb_shift),
    .classify_done    (classify_done),
    .classify_retx    (classify_retx),
    .classify_lost    (classify_lost)
);

bind alm_uci_setup alm_uci_setup_sva u_alm_uci_setup_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .step_idle  (step_idle),
    .step_decode(step_decode),
    .step_counts(step_counts),
    .step_scan  (step_scan),
    .step_need  (step_need),
    .step_check (step_check),
    .uci_param  (uci_param)
);
