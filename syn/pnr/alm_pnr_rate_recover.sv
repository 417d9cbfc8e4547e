// =============================================================================
// alm_pnr_rate_recover.sv : rate recovery and combining with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_rate_recover
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(slot_rd, rr_slot_t),
    `ALM_PNR_STREAM_SINK_PORTS(cb_in, cb_beat_t),
    `ALM_PNR_CBB_RMW_COMBINER_PORTS(rmw)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(slot_rd, rr_slot_t)
  `ALM_PNR_STREAM_SINK_WIRES(cb_in, cb_beat_t)
  `ALM_PNR_CBB_RMW_COMBINER_WIRES(rmw)

  alm_rate_recover u_rate_recover (.*);

endmodule
