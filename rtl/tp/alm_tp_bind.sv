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
