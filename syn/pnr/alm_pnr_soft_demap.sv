// =============================================================================
// alm_pnr_soft_demap.sv : soft demapper with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_soft_demap
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_STREAM_SINK_PORTS(sym_in, sym_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(llr_out, llr_beat_t)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_STREAM_SINK_WIRES(sym_in, sym_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(llr_out, llr_beat_t)

  alm_soft_demap u_soft_demap (
      .clk    (clk),
      .rst_n  (rst_n),
      .slots  (slots),
      .sym_in (sym_in),
      .llr_out(llr_out)
  );

endmodule
