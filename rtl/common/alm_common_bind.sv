// =============================================================================
// alm_common_bind.sv : checker binds for the common blocks
// =============================================================================

bind alm_fifo alm_fifo_sva #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_alm_fifo_sva (.*);

bind alm_skid alm_skid_sva #(.WIDTH(WIDTH)) u_alm_skid_sva (.*);

bind alm_axi_resp_slice alm_axi_resp_slice_sva #(.WIDTH(WIDTH)) u_alm_axi_resp_slice_sva (.*);

bind alm_seq_div alm_seq_div_sva #(
    .DIVIDEND_W(DIVIDEND_W),
    .DIVISOR_W (DIVISOR_W)
) u_alm_seq_div_sva (.*);

bind alm_ram_1rw alm_ram_1rw_sva #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_alm_ram_1rw_sva (.*);

bind alm_ram_1r1w alm_ram_1r1w_sva #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_alm_ram_1r1w_sva (.*);
