// =============================================================================
// alm_out_bind.sv : checker binds for the output unit
// =============================================================================

bind alm_crc_deseg alm_crc_deseg_sva u_alm_crc_deseg_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .col_valid     (col_valid),
    .col_ready     (col_ready),
    .col           (col),
    .crc_valid     (crc_done),
    .done_valid    (done_valid),
    .done_ready    (done_ready),
    .done          (done),
    .payload_valid (payload.valid),
    .payload_ready (payload.ready),
    .payload       (payload.data),
    .status_valid  (cb_status.valid),
    .status_ready  (cb_status.ready),
    .status        (cb_status.data),
    .slot_param    (slot_view.param),
    .halves_busy   (core_halves_busy),
    .buffer_we     (buffer_we),
    .buffer_waddr  (buffer_waddr),
    .buffer_re     (buffer_re),
    .buffer_raddr  (ram_raddr),
    .buffer_release(buffer_release)
);

bind alm_deseg_order alm_deseg_order_sva u_alm_deseg_order_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .entry_valid(entry_valid),
    .entry_ready(entry_ready),
    .entry      (entry),
    .entry_count(entry_count),
    .order_valid(order.valid),
    .order_ready(order.ready),
    .order      (order.data),
    .cb_valid   (cb_valid),
    .cb_ready   (cb_ready),
    .cb         (cb)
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
    .uci_valid     (uci_done.valid),
    .uci_ready     (uci_done.ready),
    .uci_data      (uci_done.data),
    .front_tag     (front_tag),
    .front_bytes   (slot_view.param[tag_slot(front_tag)].tbs[TBS_W-1:3]),
    .issue_payload (issue_kind == WR_PAYLOAD),
    .issue_record  (issue_kind == WR_RECORD),
    .issue_job     (issue_job),
    .line_count    (line_count),
    .pend_out_valid(pend_out_valid),
    .rec_grant     (rec_grant),
    .rec_tag       (rec_tag),
    .retire_valid  (retire.valid),
    .retire_job    (retire.job)
);

bind alm_uci_out alm_uci_out_sva #(
    .SEGMENT_BEATS(SEGMENT_BEATS)
) u_alm_uci_out_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .aw_valid    (uci_wr.aw_valid),
    .aw_ready    (uci_wr.aw_ready),
    .w_valid     (uci_wr.w_valid),
    .w_ready     (uci_wr.w_ready),
    .b_valid     (uci_wr.b_valid),
    .in_valid    (uci_in.valid),
    .in_ready    (uci_in.ready),
    .beat_take   (u_segments.beat_take),
    .beat        (u_segments.beat),
    .job_tag     (job_tag),
    .job_live    ((job_state != JOB_WAIT) || tag_live(job_tag, slots.ready, slots.lap)),
    .seg_used    (u_segments.seg_used),
    .aw_waiting  (u_issue.aw_waiting),
    .read_waiting(u_issue.read_waiting),
    .aw_open     (u_issue.aw_open),
    .aw_commit   (u_issue.aw_commit),
    .pend_room   (u_issue.pend_room)
);

bind alm_uci_segments alm_uci_segments_sva u_alm_uci_segments_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .beat_take   (beat_take),
    .beat        (beat),
    .job_run     (job_run),
    .job_place   (job_place),
    .active      (active),
    .job_bytes   (job_bytes),
    .held_valid  (held_valid),
    .held_write  (held_write),
    .write       (write),
    .write_onehot(write_onehot),
    .write_queue (write_queue),
    .write_seg   (write_seg),
    .write_index (5'(seg_beats[write_seg])),
    .reading     (reading),
    .read_seg    (read_seg),
    .read_beat   (4'(read_beat))
);

bind alm_uci_issue alm_uci_issue_sva #(
    .SEGMENT_BEATS(SEGMENT_BEATS),
    .OUTSTANDING  (OUTSTANDING)
) u_alm_uci_issue_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .aw_valid  (aw_valid),
    .aw_ready  (aw_ready),
    .aw_addr   (aw_addr),
    .aw_len    (aw_len),
    .w_valid   (w_valid),
    .w_ready   (w_ready),
    .w_data    (w_data),
    .w_strb    (w_strb),
    .w_last    (w_last),
    .aw_issue  (aw_issue),
    .aw_slot   (aw_slot),
    .withdraw  (withdraw),
    .slot_abort(slots.abort),
    .job_read  (job_read),
    .job_slot  (job_slot),
    .b_valid   (b_valid),
    .b_ready   (b_ready),
    .b_resp    (b_resp),
    .done_valid(done_out.valid),
    .done_ready(done_out.ready),
    .done      (done_out.data),
    .slot_ready(slots.ready),
    .slot_lap  (slots.lap)
);
