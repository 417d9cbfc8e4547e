// =============================================================================
// alm_pnr_uci_out.sv : UCI writer with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_uci_out
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(uci_rd, uci_param_t),
    `ALM_PNR_STREAM_SINK_PORTS(uci_in, uci_beat_t),
    `ALM_PNR_AXI_WR_MASTER_PORTS(uci_wr),
    `ALM_PNR_STREAM_SOURCE_PORTS(done_out, uci_done_t)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(uci_rd, uci_param_t)
  `ALM_PNR_STREAM_SINK_WIRES(uci_in, uci_beat_t)
  `ALM_PNR_AXI_WR_MASTER_WIRES(uci_wr)
  `ALM_PNR_STREAM_SOURCE_WIRES(done_out, uci_done_t)

  alm_uci_out u_uci_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .slots   (slots),
      .uci_rd  (uci_rd),
      .uci_in  (uci_in),
      .uci_wr  (uci_wr),
      .done_out(done_out)
  );

endmodule
