// =============================================================================
// alm_pnr_rr.sv : rate recovery and HARQ with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_rr
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(rr_rd, rr_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(prefetch_rd, prefetch_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(writeback_rd, writeback_slot_t),
    `ALM_PNR_STREAM_SINK_PORTS(cb_in, cb_beat_t),
    `ALM_PNR_HARQ_MANAGER_PORTS(harq),
    `ALM_PNR_FLAG_SOURCE_PORTS(flag),
    `ALM_PNR_AXI_RD_MASTER_PORTS(harq_rd),
    `ALM_PNR_AXI_WR_MASTER_PORTS(harq_wr),
    `ALM_PNR_STREAM_SOURCE_PORTS(dec_token, cb_token_t),
    `ALM_PNR_CBB_COL_POOL_PORTS(dec_col)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(rr_rd, rr_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(prefetch_rd, prefetch_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(writeback_rd, writeback_slot_t)
  `ALM_PNR_STREAM_SINK_WIRES(cb_in, cb_beat_t)
  `ALM_PNR_HARQ_MANAGER_WIRES(harq)
  `ALM_PNR_FLAG_SOURCE_WIRES(flag)
  `ALM_PNR_AXI_RD_MASTER_WIRES(harq_rd)
  `ALM_PNR_AXI_WR_MASTER_WIRES(harq_wr)
  `ALM_PNR_STREAM_SOURCE_WIRES(dec_token, cb_token_t)
  `ALM_PNR_CBB_COL_POOL_WIRES(dec_col)

  alm_rr u_rr (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots       (slots),
      .rr_rd       (rr_rd),
      .prefetch_rd (prefetch_rd),
      .writeback_rd(writeback_rd),
      .cb_in    (cb_in),
      .harq     (harq),
      .flag     (flag),
      .harq_rd  (harq_rd),
      .harq_wr  (harq_wr),
      .dec_token(dec_token),
      .dec_col  (dec_col)
  );

endmodule
