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
