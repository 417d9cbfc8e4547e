// =============================================================================
// alm_pnr_tp_deprecode.sv : transform deprecoder with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_tp_deprecode
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOT_RD_READER_PORTS(slot_rd, tp_slot_t),
    `ALM_PNR_STREAM_SINK_PORTS(sym_in, sym_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(sym_out, sym_beat_t),
    `ALM_PNR_FLAG_SOURCE_PORTS(flag)
);

  `ALM_PNR_SLOT_RD_READER_WIRES(slot_rd, tp_slot_t)
  `ALM_PNR_SLOT_VIEW_MONITOR_WIRES(slot_view)
  `ALM_PNR_STREAM_SINK_WIRES(sym_in, sym_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(sym_out, sym_beat_t)
  `ALM_PNR_FLAG_SOURCE_WIRES(flag)

  alm_tp_deprecode u_tp_deprecode (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_rd  (slot_rd),
      .slot_view(slot_view),
      .sym_in   (sym_in),
      .sym_out  (sym_out),
      .flag     (flag)
  );

endmodule
