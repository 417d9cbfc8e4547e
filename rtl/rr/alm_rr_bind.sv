// =============================================================================
// alm_rr_bind.sv : checker binds for the rate recovery cluster
// =============================================================================

bind alm_cb_buffer alm_cb_buffer_sva u_alm_cb_buffer_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .phase_bits    ({phase[2], phase[1], phase[0]}),
    .fill_ptr      (fill_ptr),
    .combine_ptr   (combine_ptr),
    .fill_free     (fill.free),
    .fill_clear    (fill.clear),
    .fill_wr_valid (fill.wr_valid),
    .fill_done     (fill.done),
    .fill_token    (fill.token),
    .rmw_ready     (rmw.ready),
    .rmw_rd        (rmw.rd),
    .rmw_wr        (rmw.wr),
    .rmw_rd_buffer (rmw.rd_buffer),
    .rmw_wr_buffer (rmw.wr_buffer),
    .rmw_done      (rmw.done),
    .enter         (drain.enter),
    .enter_token   (drain.token),
    .dec_req       (dec_col.req),
    .dec_req_buffer(dec_col.req_buffer),
    .dec_req_column(dec_col.req_column),
    .dec_rsp_valid (dec_col.rsp_valid),
    .release_valid (dec_col.release_valid),
    .release_buffer(dec_col.release_buffer),
    .wb_rd_valid   (drain.rd_valid),
    .wb_rd_ready   (drain.rd_ready),
    .wb_rd_buffer  (drain.rd_buffer),
    .wb_rsp_valid  (drain.rsp_valid),
    .wb_done       (drain.wb_done),
    .wb_buffer     (drain.wb_buffer)
);

bind alm_rr_input alm_rr_input_sva u_alm_rr_input_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_beat       (in_data),
    .beat_fire     (beat_fire),
    .beat          (beat),
    .streaming     (streaming),
    .skip          (skip),
    .stream_token  (stream_token),
    .open          (open),
    .look_token    (look_token),
    .filled        (filled),
    .back_empty    (back == BACK_EMPTY),
    .drain_buffer  (drain_buffer),
    .rmw_ready     (rmw_ready),
    .rmw_token     (rmw_token),
    .rmw_next_ready(rmw_next_ready),
    .rmw_next_token(rmw_next_token),
    .rmw_done      (rmw_done)
);

bind alm_rate_recover alm_rate_recover_sva #(
    .MAX_ROWS(MAX_ROWS)
) u_alm_rate_recover_sva (
    .clk(clk),
    .rst_n(rst_n),
    .skip(skip),
    .buffer(buffer),
    .drain_buffer(drain_buffer),
    .rmw_wr(rmw.wr),
    .rmw_wr_buffer(rmw.wr_buffer),
    .rmw_done(rmw.done),
    .row_pushes({
      row_pushes[7],
      row_pushes[6],
      row_pushes[5],
      row_pushes[4],
      row_pushes[3],
      row_pushes[2],
      row_pushes[1],
      row_pushes[0]
    })
);

bind alm_rr_row_start alm_rr_row_start_sva u_alm_rr_row_start_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .setup      (setup),
    .setup_first(setup && setup_count == '0),
    .gen_q      (gen_q),
    .row_offset (row_offset),
    .ncb_free   (ncb_free),
    .load_valid (load_valid),
    .load_word  (load_pos.word),
    .load_lane  (load_pos.lane),
    .zc         (zc)
);

bind alm_rr_row alm_rr_row_sva u_alm_rr_row_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .fifo_count (fifo_count),
    .fifo_write (fifo_write),
    .fifo_read  (fifo_read),
    .pushes     (pushes),
    .close      (close),
    .final_valid(final_valid)
);

bind alm_rr_bank alm_rr_bank_sva #(
    .MAX_ROWS(MAX_ROWS)
) u_alm_rr_bank_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .grant  (grant),
    .rd     (rd),
    .wr     (wr)
);

bind alm_harq_prefetch alm_harq_prefetch_sva u_alm_harq_prefetch_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .ar_valid  (harq_rd.ar_valid),
    .ar_ready  (harq_rd.ar_ready),
    .ar_addr   (harq_rd.ar_addr),
    .ar_len    (harq_rd.ar_len),
    .r_valid   (harq_rd.r_valid),
    .r_ready   (harq_rd.r_ready),
    .fill_req  (harq.fill_req),
    .fill_job  (harq.fill_job),
    .fill_ack  (harq.fill_ack),
    .flag_push (fill_flag_push),
    .flag_ready(fill_flag_ready),
    .start     (fill_state == FILL_CLEAR && fill_prefetch && !fill_skip),
    .lines     (fill_lines),
    .fmt       (fill_fmt),
    .reading   (fill_state == FILL_READ),
    .line_valid(line_valid),
    .line_last (fill_bypass ? r_left == 11'd1 : line_last),
    .line_write(fill.wr_valid)
);

bind alm_harq_writeback alm_harq_writeback_sva #(
    .SEQ_W(WB_SEQ_W)
) u_alm_harq_writeback_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .aw_valid         (harq_wr.aw_valid),
    .aw_ready         (harq_wr.aw_ready),
    .aw_addr          (harq_wr.aw_addr),
    .aw_len           (harq_wr.aw_len),
    .w_valid          (harq_wr.w_valid),
    .w_ready          (harq_wr.w_ready),
    .w_last           (harq_wr.w_last),
    .w_strb           (harq_wr.w_strb),
    .b_valid          (harq_wr.b_valid),
    .b_ready          (harq_wr.b_ready),
    .b_resp           (harq_wr.b_resp),
    .aw_idle          (aw_state == AW_IDLE),
    .burst_seq        (burst.seq),
    .resp_seq         (resp.seq),
    .wb_valid         (harq.wb_valid),
    .wb_job           (harq.wb_job),
    .enter            (drain.enter),
    .token_ready      (wb_push_ready),
    .data_push        (data_push),
    .data_ready       (data_ready),
    .data_valid       (data_valid),
    .head_push        (ram_read_q),
    .head_ready       (head_ready),
    .flag_push        (wr_flag_push),
    .flag_ready       (wr_flag_ready),
    .resp_push        (resp_push),
    .resp_ready       (resp_ready),
    .token_skip       (wb_token.skip),
    .reading          (wb_state == WB_READ),
    .setup            (wb_state == WB_SETUP),
    .high_column      (wb_high),
    .groups           (wb_groups),
    .fmt              (wb_fmt),
    .stop             (wb_stop),
    .burst_push       (burst_push),
    .burst_push_marker(burst_in.marker),
    .burst_push_addr  (burst_in.addr),
    .burst_push_len   (burst_in.len),
    .burst_pop        (burst_pop),
    .burst_pop_marker (burst.marker),
    .burst_pop_killed (!aw_fire),
    .burst_pop_addr   (burst.addr),
    .data_last        (wb_bypass ? last_pipe[READ_DELAY-1] : pack_last),
    .data_pop         (data_pop)
);

bind alm_harq_mgr alm_harq_mgr_sva u_alm_harq_mgr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .enter         (drain.enter),
    .dec_push_ready(dec_push_ready),
    .dec_valid     (dec_token.valid),
    .dec_ready     (dec_token.ready),
    .dec_data      (dec_token.data),
    .flag_valid    (flag.valid)
);

bind alm_sb_pack alm_sb_pack_sva u_alm_sb_pack_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .fmt       (fmt),
    .shift     (shift),
    .line_valid(line_valid),
    .line_last (line_last),
    .line      (line),
    .beat_valid(beat_valid),
    .beat_data (beat_data),
    .beat_last (beat_last)
);

bind alm_sb_unpack alm_sb_unpack_sva u_alm_sb_unpack_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .fmt       (fmt),
    .shift     (shift),
    .lines     (lines),
    .beat_valid(beat_valid),
    .beat_ready(beat_ready),
    .beat_data (beat_data),
    .line_valid(line_valid),
    .line      (line),
    .line_last (line_last),
    .held_valid(held_valid),
    .held_split(consume)
);
