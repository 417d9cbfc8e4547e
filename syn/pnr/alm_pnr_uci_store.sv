// =============================================================================
// alm_pnr_uci_store.sv : UCI store with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_uci_store
  import alm_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       write,
    input  uci_param_t write_param,
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(uci_map_rd, uci_param_t),
    `ALM_PNR_SLOT_RD_PROVIDER_PORTS(uci_out_rd, uci_param_t)
);

  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(uci_map_rd, uci_param_t)
  `ALM_PNR_SLOT_RD_PROVIDER_WIRES(uci_out_rd, uci_param_t)

  alm_uci_store u_uci_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (write),
      .write_param(write_param),
      .uci_map_rd (uci_map_rd),
      .uci_out_rd (uci_out_rd)
  );

endmodule
