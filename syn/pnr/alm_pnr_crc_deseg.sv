// =============================================================================
// alm_pnr_crc_deseg.sv : CRC and desegmentation with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_crc_deseg
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOT_RD_READER_PORTS(crc_rd, crc_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(unpack_rd, unpack_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(pack_rd, pack_slot_t),
    `ALM_PNR_READOUT_DESEG_PORTS(readout),
    `ALM_PNR_STREAM_SOURCE_PORTS(payload, payload_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(cb_status, cb_status_t)
);

  `ALM_PNR_SLOT_RD_READER_WIRES(crc_rd, crc_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(unpack_rd, unpack_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(pack_rd, pack_slot_t)
  `ALM_PNR_SLOT_VIEW_MONITOR_WIRES(slot_view)
  `ALM_PNR_READOUT_DESEG_WIRES(readout)
  `ALM_PNR_STREAM_SOURCE_WIRES(payload, payload_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(cb_status, cb_status_t)

  alm_crc_deseg u_crc_deseg (
      .clk      (clk),
      .rst_n    (rst_n),
      .crc_rd   (crc_rd),
      .unpack_rd(unpack_rd),
      .pack_rd  (pack_rd),
      .slot_view(slot_view),
      .readout  (readout),
      .payload  (payload),
      .cb_status(cb_status)
  );

endmodule
