// =============================================================================
// alm_pnr_out_dma.sv : output DMA with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_out_dma
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(front_rd, out_front_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(burst_rd, out_burst_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(record_rd, out_record_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(status_rd, status_t),
    `ALM_PNR_STREAM_SINK_PORTS(payload, payload_beat_t),
    `ALM_PNR_STREAM_SINK_PORTS(cb_status, cb_status_t),
    `ALM_PNR_STREAM_SINK_PORTS(uci_done, uci_done_t),
    `ALM_PNR_AXI_WR_MASTER_PORTS(out_wr),
    `ALM_PNR_RETIRE_SOURCE_PORTS(retire)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(front_rd, out_front_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(burst_rd, out_burst_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(record_rd, out_record_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(status_rd, status_t)
  `ALM_PNR_SLOT_VIEW_MONITOR_WIRES(slot_view)
  `ALM_PNR_STREAM_SINK_WIRES(payload, payload_beat_t)
  `ALM_PNR_STREAM_SINK_WIRES(cb_status, cb_status_t)
  `ALM_PNR_STREAM_SINK_WIRES(uci_done, uci_done_t)
  `ALM_PNR_AXI_WR_MASTER_WIRES(out_wr)
  `ALM_PNR_RETIRE_SOURCE_WIRES(retire)

  alm_out_dma u_out_dma (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .front_rd (front_rd),
      .burst_rd (burst_rd),
      .record_rd(record_rd),
      .status_rd(status_rd),
      .slot_view(slot_view),
      .payload  (payload),
      .cb_status(cb_status),
      .uci_done (uci_done),
      .out_wr   (out_wr),
      .retire   (retire)
  );

endmodule
