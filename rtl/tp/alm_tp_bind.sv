// =============================================================================
// alm_tp_bind.sv : checker binds for the transform deprecoder
// =============================================================================

bind alm_tp_butterfly alm_tp_butterfly_sva u_alm_tp_butterfly_sva (.*);

bind alm_tp_engine alm_tp_engine_sva #(
    .WRITE_DELAY(WriteDelay)
) u_alm_tp_engine_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .start_size    (start_size),
    .busy          (busy),
    .done          (done),
    .done_sat      (done_sat),
    .rd_en         (rd_en),
    .rd_addr       (rd_addr),
    .wr_en         (wr_en),
    .wr_addr       (wr_addr),
    .stage         (stage),
    .stage_radix   (stage_radix),
    .issue_valid   (issue_valid),
    .lanes_busy    (slot_valid[ReadDelay-1:0] != '0 || bfly_in_valid),
    .out_valid     (out_valid),
    .bfly_out_valid(bfly_out_valid)
);

bind alm_tp_deprecode alm_tp_deprecode_sva u_alm_tp_deprecode_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .slot_view     (slot_view),
    .in_valid      (sym_in.valid),
    .in_ready      (sym_in.ready),
    .in_data       (sym_in.data),
    .out_valid     (sym_out.valid),
    .out_ready     (sym_out.ready),
    .out_data      (sym_out.data),
    .flag_valid    (flag.valid),
    .flag_job      (flag.job),
    .flag_flags    (flag.flags),
    .state         (u_buffers.state),
    .claim         (claim),
    .claim_buffer  (claim_buffer),
    .write_valid   (write_valid),
    .write_buffer  (write_buffer),
    .close         (close),
    .close_size    (close_size),
    .engine_start  (engine_start),
    .engine_busy   (engine_busy),
    .engine_done   (engine_done),
    .engine_rd_en  (engine_rd_en),
    .engine_wr_en  (engine_wr_en),
    .out_claim     (out_claim),
    .ready_buffer  (ready_buffer),
    .ready_fields  (ready_fields),
    .out_release   (out_release),
    .release_buffer(release_buffer),
    .read_valid    (read_valid),
    .read_buffer   (read_buffer),
    .fifo_push     (u_output.push),
    .fifo_in_ready (u_output.fifo_in_ready),
    .bypass_full   (u_output.bypass_full),
    .tp_idle       (tp_idle),
    .symbol_end    (u_input.symbol_end)
);
