// =============================================================================
// alm_rr.sv : rate recovery, CB buffer pool and HARQ manager
// =============================================================================

module alm_rr
  import alm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          alm_slot_if.reader    slots,
          alm_slot_rd_if.reader rr_rd,
          alm_slot_rd_if.reader prefetch_rd,
          alm_slot_rd_if.reader writeback_rd,
          alm_stream_if.sink    cb_in,
          alm_harq_if.manager   harq,
          alm_flag_if.source    flag,
          alm_axi_rd_if.master  harq_rd,
          alm_axi_wr_if.master  harq_wr,
          alm_stream_if.source  dec_token,
          alm_cbb_col_if.pool   dec_col
);

  alm_cbb_fill_if fill ();
  alm_cbb_rmw_if rmw ();
  alm_cbb_drain_if drain ();

  // ---------------------------------------------------------------------------
  // Rate recovery and combining
  // ---------------------------------------------------------------------------

  alm_rate_recover u_rate_recover (
      .clk(clk),
      .rst_n(rst_n),
      .slots(slots),
      .slot_rd(rr_rd),
      .cb_in(cb_in),
      .rmw(rmw)
  );

  // ---------------------------------------------------------------------------
  // CB buffers
  // ---------------------------------------------------------------------------

  alm_cb_buffer u_cb_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .fill   (fill),
      .rmw    (rmw),
      .drain  (drain),
      .dec_col(dec_col)
  );

  // ---------------------------------------------------------------------------
  // HARQ prefetch and write-back
  // ---------------------------------------------------------------------------

  alm_harq_mgr u_harq_mgr (
      .clk         (clk),
      .rst_n       (rst_n),
      .slots       (slots),
      .prefetch_rd (prefetch_rd),
      .writeback_rd(writeback_rd),
      .harq        (harq),
      .flag        (flag),
      .harq_rd     (harq_rd),
      .harq_wr     (harq_wr),
      .fill        (fill),
      .drain       (drain),
      .dec_token   (dec_token)
  );

endmodule
