// =============================================================================
// alm_fe_bind.sv : checker binds for the front-end units
// =============================================================================

bind alm_layer_demap alm_layer_demap_sva u_alm_layer_demap_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .slots        (slots),
    .slot_view    (slot_view),
    .out_valid    (sym_out.valid),
    .out_ready    (sym_out.ready),
    .out_data     (sym_out.data),
    .flag_valid   (flag.valid),
    .flag_job     (flag.job),
    .flag_flags   (flag.flags),
    .done_valid   (packet_done.valid),
    .done_job     (packet_done.job),
    .second_beat  (second_beat)
);

bind alm_soft_demap alm_soft_demap_sva u_alm_soft_demap_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .slot_view(slot_view),
    .in_valid (sym_in.valid),
    .in_ready (sym_in.ready),
    .in_data  (sym_in.data),
    .out_valid(llr_out.valid),
    .out_ready(llr_out.ready),
    .out_data (llr_out.data)
);

bind alm_descrambler alm_descrambler_sva #(
    .JUMP_STAGES(JumpStages)
) u_alm_descrambler_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .slots      (slots),
    .slot_view  (slot_view),
    .in_valid   (llr_in.valid),
    .in_ready   (llr_in.ready),
    .in_data    (llr_in.data),
    .tag_valid  (tag_in.valid),
    .tag_ready  (tag_in.ready),
    .tag_data   (tag_in.data),
    .out_valid  (llr_out.valid),
    .out_ready  (llr_out.ready),
    .out_data   (llr_out.data),
    .take       (take),
    .start_take (start_take),
    .beat       (beat),
    .at_start   (at_start),
    .head_ready (head_ready),
    .issue_job  (issue_job),
    .issue      (issue),
    .restart    (restart),
    .stage_valid(stage_valid),
    .stage_open (stage_open),
    .stage_job  (stage_job)
);

bind alm_cb_split alm_cb_split_sva u_alm_cb_split_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_view    (slot_view),
    .in_valid     (llr_in.valid),
    .in_ready     (llr_in.ready),
    .in_data      (llr_in.data),
    .out_valid    (cb_out.valid),
    .out_ready    (cb_out.ready),
    .out_data     (cb_out.data),
    .push         (push),
    .push_job_last(stage_beat.last),
    .push_job     (beat.job),
    .push_cb      (beat.cb),
    .push_cb_last (beat.last)
);

bind alm_uci_demux alm_uci_demux_sva u_alm_uci_demux_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (llr_in.valid),
    .in_ready (llr_in.ready),
    .in_data  (llr_in.data),
    .sch_valid(sch_out.valid),
    .sch_ready(sch_out.ready),
    .sch_data (sch_out.data),
    .uci_valid(uci_out.valid),
    .uci_ready(uci_out.ready),
    .uci_data (uci_out.data),
    .sch_room (sch_room),
    .uci_room (uci_room),
    .sch_push (sch_push),
    .uci_push (uci_push),
    .sch_beat (sch_beat),
    .uci_beat (uci_beat)
);

bind alm_uci_map alm_uci_map_sva #(
    .STEPS(Steps)
) u_alm_uci_map_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .slots       (slots),
    .walk_job    (walk_job),
    .accept      (accept),
    .entry       (entry),
    .plan_push   (plan_push),
    .plan_ready  (plan_ready),
    .tag_push    (tag_push),
    .tag_ready   (tag_ready),
    .div_start   (div_start),
    .div_busy    (div_busy),
    .div_dividend(div_dividend),
    .div_divisor (div_divisor),
    .out_valid   (tag_out.valid),
    .out_ready   (tag_out.ready),
    .out_data    (tag_out.data)
);
