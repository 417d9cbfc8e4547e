// =============================================================================
// alm_ldpc_bind.sv : checker binds for the LDPC decoder
// =============================================================================

bind alm_ldpc_seq alm_ldpc_seq_sva #(
    .DEC_COL_LATENCY(DEC_COL_LATENCY)
) u_alm_ldpc_seq_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .dec_token_valid  (dec_token.valid),
    .dec_token_ready  (dec_token.ready),
    .col_req          (col_req),
    .col_rsp_valid    (col_rsp_valid),
    .release_valid    (release_valid),
    .read_valid       (read_valid),
    .read_readout     (read_op.readout),
    .read_column      (read_op.column),
    .read_last        (read_op.last),
    .copy_valid       (copy_valid),
    .write_valid      (write_valid),
    .write_column     (write_column),
    .layer_done       (layer_done),
    .iter_max         (iter_max),
    .issued_iterations(issued_iterations),
    .ro_col_valid     (ro_col_valid),
    .ro_col_ready     (ro_col_ready),
    .ro_col           (ro_col),
    .ro_done_valid    (ro_done_valid),
    .ro_done_ready    (ro_done_ready),
    .ro_done          (ro_done)
);

bind alm_ldpc_dp alm_ldpc_dp_sva u_alm_ldpc_dp_sva (.*);

bind alm_dec_dispatch alm_dec_dispatch_sva u_alm_dec_dispatch_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .dec_token_valid(dec_token.valid),
    .dec_token_ready(dec_token.ready),
    .dec_token_data (dec_token.data),
    .dec_req        (dec_col.req),
    .dec_release    (dec_col.release_valid),
    .dec_rsp_valid  (dec_col.rsp_valid),
    .dec_rsp_llr    (dec_col.rsp_llr),
    .core_valid     (core_valid),
    .core_ready     (core_ready),
    .core_req       (core_req),
    .core_release   (core_release),
    .core_rsp_valid (core_rsp_valid),
    .rsp_llr        (rsp_llr),
    .order_valid    (order.valid),
    .order_ready    (order.ready),
    .order_data     (order.data),
    .order_count    (order_count)
);
