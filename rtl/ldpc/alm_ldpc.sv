// =============================================================================
// alm_ldpc.sv : layered LDPC decoder for both base graphs
// =============================================================================

module alm_ldpc
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
#(
    parameter int DEC_COL_LATENCY = COL_READ_LATENCY
) (
    input logic clk,
    input logic rst_n,

    alm_slot_if.reader     slots,
    alm_slot_rd_if.reader  slot_rd,
    alm_stream_if.sink     dec_token,
    alm_cbb_col_if.decoder dec_col,
    alm_readout_if.decoder readout
);

  logic     [    ZC_W-1:0] zc;
  logic     [OFFSET_W-1:0] ms_offset;
  logic                    read_valid;
  read_op_t                read_op;
  logic                    copy_valid;
  copy_op_t                copy_op;
  logic                    write_valid;
  logic     [   COL_W-1:0] write_column;
  logic                    layer_done;
  logic                    layer_parity_ok;
  logic                    layer_sign_changed;
  logic                    readout_valid;
  logic     [       P-1:0] readout_bits;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  alm_ldpc_seq #(
      .DEC_COL_LATENCY(DEC_COL_LATENCY)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .slots             (slots),
      .slot_rd           (slot_rd),
      .dec_token         (dec_token),
      .col_req           (dec_col.req),
      .col_req_buffer    (dec_col.req_buffer),
      .col_req_column    (dec_col.req_column),
      .col_rsp_valid     (dec_col.rsp_valid),
      .release_valid     (dec_col.release_valid),
      .release_buffer    (dec_col.release_buffer),
      .zc                (zc),
      .ms_offset         (ms_offset),
      .read_valid        (read_valid),
      .read_op           (read_op),
      .copy_valid        (copy_valid),
      .copy_op           (copy_op),
      .write_valid       (write_valid),
      .write_column      (write_column),
      .layer_done        (layer_done),
      .layer_parity_ok   (layer_parity_ok),
      .layer_sign_changed(layer_sign_changed),
      .readout_valid     (readout_valid),
      .readout_bits      (readout_bits),
      .ro_col_valid      (readout.col_valid),
      .ro_col_ready      (readout.col_ready),
      .ro_col            (readout.col),
      .ro_crc_valid      (readout.crc_valid),
      .ro_crc_pass       (readout.crc_pass),
      .ro_done_valid     (readout.done_valid),
      .ro_done_ready     (readout.done_ready),
      .ro_done           (readout.done)
  );

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------

  alm_ldpc_dp u_dp (
      .clk               (clk),
      .rst_n             (rst_n),
      .zc                (zc),
      .ms_offset         (ms_offset),
      .read_valid        (read_valid),
      .read_op           (read_op),
      .copy_valid        (copy_valid),
      .copy_op           (copy_op),
      .copy_llr          (dec_col.rsp_llr),
      .write_valid       (write_valid),
      .write_column      (write_column),
      .layer_done        (layer_done),
      .layer_parity_ok   (layer_parity_ok),
      .layer_sign_changed(layer_sign_changed),
      .readout_valid     (readout_valid),
      .readout_bits      (readout_bits)
  );

endmodule
