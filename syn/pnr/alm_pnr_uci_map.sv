// =============================================================================
// alm_pnr_uci_map.sv : UCI RE map with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_uci_map
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(uci_rd, uci_param_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(tag_out, uci_tag_t)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(uci_rd, uci_param_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(tag_out, uci_tag_t)

  alm_uci_map u_uci_map (
      .clk    (clk),
      .rst_n  (rst_n),
      .slots  (slots),
      .uci_rd (uci_rd),
      .tag_out(tag_out)
  );

endmodule
