// =============================================================================
// alm_pnr_harq_mgr.sv : HARQ prefetch and write-back with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_harq_mgr
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(prefetch_rd, prefetch_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(writeback_rd, writeback_slot_t),
    `ALM_PNR_HARQ_MANAGER_PORTS(harq),
    `ALM_PNR_FLAG_SOURCE_PORTS(flag),
    `ALM_PNR_AXI_RD_MASTER_PORTS(harq_rd),
    `ALM_PNR_AXI_WR_MASTER_PORTS(harq_wr),
    `ALM_PNR_CBB_FILL_MANAGER_PORTS(fill),
    `ALM_PNR_CBB_DRAIN_MANAGER_PORTS(drain),
    `ALM_PNR_STREAM_SOURCE_PORTS(dec_token, cb_token_t)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(prefetch_rd, prefetch_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(writeback_rd, writeback_slot_t)
  `ALM_PNR_HARQ_MANAGER_WIRES(harq)
  `ALM_PNR_FLAG_SOURCE_WIRES(flag)
  `ALM_PNR_AXI_RD_MASTER_WIRES(harq_rd)
  `ALM_PNR_AXI_WR_MASTER_WIRES(harq_wr)
  `ALM_PNR_CBB_FILL_MANAGER_WIRES(fill)
  `ALM_PNR_CBB_DRAIN_MANAGER_WIRES(drain)
  `ALM_PNR_STREAM_SOURCE_WIRES(dec_token, cb_token_t)

  alm_harq_mgr u_harq_mgr (.*);

endmodule
