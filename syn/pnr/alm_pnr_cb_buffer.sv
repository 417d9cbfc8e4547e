// =============================================================================
// alm_pnr_cb_buffer.sv : CB buffer pool with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_cb_buffer
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_CBB_FILL_POOL_PORTS(fill),
    `ALM_PNR_CBB_RMW_POOL_PORTS(rmw),
    `ALM_PNR_CBB_DRAIN_POOL_PORTS(drain),
    `ALM_PNR_CBB_COL_POOL_PORTS(dec_col)
);

  `ALM_PNR_CBB_FILL_POOL_WIRES(fill)
  `ALM_PNR_CBB_RMW_POOL_WIRES(rmw)
  `ALM_PNR_CBB_DRAIN_POOL_WIRES(drain)
  `ALM_PNR_CBB_COL_POOL_WIRES(dec_col)

  alm_cb_buffer u_cb_buffer (.*);

endmodule
