// =============================================================================
// alm_pnr_crc_deseg.sv : CRC and desegmentation with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_crc_deseg
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_READOUT_DESEG_PORTS(readout),
    `ALM_PNR_STREAM_SOURCE_PORTS(payload, payload_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(cb_status, cb_status_t)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_READOUT_DESEG_WIRES(readout)
  `ALM_PNR_STREAM_SOURCE_WIRES(payload, payload_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(cb_status, cb_status_t)

  alm_crc_deseg u_crc_deseg (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .readout  (readout),
      .payload  (payload),
      .cb_status(cb_status)
  );

endmodule
