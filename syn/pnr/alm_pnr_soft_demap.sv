// =============================================================================
// alm_pnr_soft_demap.sv : soft demapper with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_soft_demap
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOT_RD_READER_PORTS(slot_rd, soft_demap_slot_t),
    `ALM_PNR_STREAM_SINK_PORTS(sym_in, sym_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(llr_out, llr_beat_t)
);

  `ALM_PNR_SLOT_RD_READER_WIRES(slot_rd, soft_demap_slot_t)
  `ALM_PNR_SLOT_VIEW_MONITOR_WIRES(slot_view)
  `ALM_PNR_STREAM_SINK_WIRES(sym_in, sym_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(llr_out, llr_beat_t)

  alm_soft_demap u_soft_demap (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot_rd  (slot_rd),
      .slot_view(slot_view),
      .sym_in (sym_in),
      .llr_out(llr_out)
  );

endmodule
