// =============================================================================
// alm_pnr_descrambler.sv : descrambler with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_descrambler
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(slot_rd, descrambler_slot_t),
    `ALM_PNR_STREAM_SINK_PORTS(llr_in, llr_beat_t),
    `ALM_PNR_STREAM_SINK_PORTS(tag_in, uci_tag_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(llr_out, llr_tag_beat_t)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(slot_rd, descrambler_slot_t)
  `ALM_PNR_SLOT_VIEW_MONITOR_WIRES(slot_view)
  `ALM_PNR_STREAM_SINK_WIRES(llr_in, llr_beat_t)
  `ALM_PNR_STREAM_SINK_WIRES(tag_in, uci_tag_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(llr_out, llr_tag_beat_t)

  alm_descrambler u_descrambler (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .slot_rd  (slot_rd),
      .slot_view(slot_view),
      .llr_in   (llr_in),
      .tag_in   (tag_in),
      .llr_out  (llr_out)
  );

endmodule
