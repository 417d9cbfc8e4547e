// =============================================================================
// alm_common_bind.sv : checker binds for the common blocks
// =============================================================================

bind alm_fifo alm_fifo_sva #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_alm_fifo_sva (.*);
