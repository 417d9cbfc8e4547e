// =============================================================================
// alm_out_bind.sv : checker binds for the output unit
// =============================================================================

bind alm_crc_deseg alm_crc_deseg_sva u_alm_crc_deseg_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .col_valid        (readout.col_valid),
    .col_ready        (readout.col_ready),
    .col              (readout.col),
    .crc_valid        (readout.crc_valid),
    .done_valid       (readout.done_valid),
    .done_ready       (readout.done_ready),
    .done             (readout.done),
    .payload_valid    (payload.valid),
    .payload_ready    (payload.ready),
    .payload          (payload.data),
    .status_valid     (cb_status.valid),
    .status_ready     (cb_status.ready),
    .status           (cb_status.data),
    .done_job_cbs     (slot_view.param[tag_slot(readout.done.job)].c),
    .payload_job_bytes(slot_view.param[tag_slot(payload.data.job)].tbs[TBS_W-1:3]),
    .halves_busy      (halves_busy)
);

bind alm_out_dma alm_out_dma_sva u_alm_out_dma_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .aw_valid      (aw_valid),
    .aw_ready      (aw_ready),
    .aw_addr       (aw_addr),
    .aw_len        (aw_len),
    .w_valid       (w_valid),
    .w_ready       (w_ready),
    .w_data        (w_data),
    .w_strb        (w_strb),
    .w_last        (w_last),
    .b_valid       (b_valid),
    .b_ready       (b_ready),
    .payload_valid (payload.valid),
    .payload_ready (payload.ready),
    .payload_job   (payload.data.job),
    .payload_bytes (payload.data.bytes),
    .payload_last  (payload.data.last),
    .status_valid  (cb_status.valid),
    .status_ready  (cb_status.ready),
    .status_job    (cb_status.data.job),
    .status_cb     (cb_status.data.cb),
    .status_last_cb(cb_status.data.last_cb),
    .front_tag     (front_tag),
    .front_bytes   (slot_view.param[tag_slot(front_tag)].tbs[TBS_W-1:3]),
    .issue_payload (issue_kind == WR_PAYLOAD),
    .issue_record  (issue_kind == WR_RECORD),
    .issue_job     (issue_job),
    .line_count    (line_count),
    .pend_out_valid(pend_out_valid),
    .retire_valid  (retire.valid),
    .retire_job    (retire.job)
);
