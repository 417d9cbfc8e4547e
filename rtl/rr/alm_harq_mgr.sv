// =============================================================================
// alm_harq_mgr.sv : HARQ prefetch, write-back and decoder tokens
// =============================================================================

module alm_harq_mgr
  import alm_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_if.reader       slots,
          alm_slot_rd_if.reader    prefetch_rd,
          alm_slot_rd_if.reader    writeback_rd,
          alm_harq_if.manager      harq,
          alm_flag_if.source       flag,
          alm_axi_rd_if.master     harq_rd,
          alm_axi_wr_if.master     harq_wr,
          alm_cbb_fill_if.manager  fill,
          alm_cbb_drain_if.manager drain,
          alm_stream_if.source     dec_token
);

  // The queue cannot overflow because only three buffers exist
  // verilator lint_off UNUSEDSIGNAL
  logic           dec_push_ready;
  logic     [2:0] dec_token_count;
  // verilator lint_on UNUSEDSIGNAL

  logic           dec_token_valid;
  logic           fill_flag_valid;
  job_tag_t       fill_flag_job;
  status_t        fill_flag_flags;
  logic           wr_flag_valid;
  logic           wr_flag_ready;
  job_tag_t       wr_flag_job;
  status_t        wr_flag_flags;

  // ===========================================================================
  // Fill and prefetch
  // ===========================================================================

  alm_harq_prefetch u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .slots     (slots),
      .slot_rd   (prefetch_rd),
      .harq      (harq),
      .harq_rd   (harq_rd),
      .fill      (fill),
      .flag_valid(fill_flag_valid),
      .flag_ready(1'b1),
      .flag_job  (fill_flag_job),
      .flag_flags(fill_flag_flags)
  );

  // ===========================================================================
  // Decoder tokens and write-back
  // ===========================================================================

  alm_fifo #(
      .WIDTH       ($bits(cb_token_t)),
      .DEPTH       (CB_BUFS + 1),
      .FALL_THROUGH(1'b0)
  ) u_dec_tokens (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain.enter),
      .in_ready (dec_push_ready),
      .in_data  (drain.token),
      .out_valid(dec_token_valid),
      .out_ready(dec_token.ready),
      .out_data (dec_token.data),
      .count    (dec_token_count)
  );

  assign dec_token.valid = dec_token_valid && rst_n;

  alm_harq_writeback u_writeback (
      .clk       (clk),
      .rst_n     (rst_n),
      .slots     (slots),
      .slot_rd   (writeback_rd),
      .harq      (harq),
      .harq_wr   (harq_wr),
      .drain     (drain),
      .flag_valid(wr_flag_valid),
      .flag_ready(wr_flag_ready),
      .flag_job  (wr_flag_job),
      .flag_flags(wr_flag_flags)
  );

  // ===========================================================================
  // Flags
  // ===========================================================================

  // Prefetch flags are taken first; the flag port has no back-pressure
  assign wr_flag_ready = !fill_flag_valid;
  assign flag.valid    = (fill_flag_valid || wr_flag_valid) && rst_n;
  assign flag.job      = fill_flag_valid ? fill_flag_job : wr_flag_job;
  assign flag.flags    = fill_flag_valid ? fill_flag_flags : wr_flag_flags;

endmodule
