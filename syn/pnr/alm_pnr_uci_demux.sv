// =============================================================================
// alm_pnr_uci_demux.sv : UCI demultiplexer with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_uci_demux
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_STREAM_SINK_PORTS(llr_in, llr_tag_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(sch_out, llr_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(uci_out, uci_beat_t)
);

  `ALM_PNR_STREAM_SINK_WIRES(llr_in, llr_tag_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(sch_out, llr_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(uci_out, uci_beat_t)

  alm_uci_demux u_uci_demux (
      .clk    (clk),
      .rst_n  (rst_n),
      .llr_in (llr_in),
      .sch_out(sch_out),
      .uci_out(uci_out)
  );

endmodule
