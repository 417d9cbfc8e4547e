// =============================================================================
// alm_pnr_cb_split.sv : code-block splitter with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_cb_split
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_STREAM_SINK_PORTS(llr_in, llr_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(cb_out, cb_beat_t)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_STREAM_SINK_WIRES(llr_in, llr_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(cb_out, cb_beat_t)

  alm_cb_split u_cb_split (
      .clk   (clk),
      .rst_n (rst_n),
      .slots (slots),
      .llr_in(llr_in),
      .cb_out(cb_out)
  );

endmodule
