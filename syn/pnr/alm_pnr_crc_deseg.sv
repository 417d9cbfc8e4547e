// =============================================================================
// alm_pnr_crc_deseg.sv : CRC and desegmentation with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_crc_deseg
  import alm_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // slot read ports of the CB CRC checks, one per core
    output logic        [DEC_CORES-1:0][SLOT_W-1:0] crc_rd_slot,
    input  crc_slot_t   [DEC_CORES-1:0]             crc_rd_fields,
    `ALM_PNR_SLOT_RD_READER_PORTS(unpack_rd, unpack_slot_t),
    `ALM_PNR_SLOT_RD_READER_PORTS(pack_rd, pack_slot_t),
    // readouts, one per core
    input  logic        [DEC_CORES-1:0]             readout_col_valid,
    output logic        [DEC_CORES-1:0]             readout_col_ready,
    input  dec_column_t [DEC_CORES-1:0]             readout_col,
    output logic        [DEC_CORES-1:0]             readout_crc_valid,
    output logic        [DEC_CORES-1:0]             readout_crc_pass,
    input  logic        [DEC_CORES-1:0]             readout_done_valid,
    output logic        [DEC_CORES-1:0]             readout_done_ready,
    input  dec_done_t   [DEC_CORES-1:0]             readout_done,
    `ALM_PNR_STREAM_SINK_PORTS(order, dec_order_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(payload, payload_beat_t),
    `ALM_PNR_STREAM_SOURCE_PORTS(cb_status, cb_status_t)
);

  // ===========================================================================
  // Per-core interfaces
  // ===========================================================================

  alm_slot_rd_if #(.T(crc_slot_t)) crc_rd[DEC_CORES] ();
  alm_readout_if readout[DEC_CORES] ();

  for (genvar core = 0; core < DEC_CORES; core++) begin : g_core
    assign crc_rd_slot[core]          = crc_rd[core].slot;
    assign crc_rd[core].fields        = crc_rd_fields[core];

    assign readout[core].col_valid    = readout_col_valid[core];
    assign readout_col_ready[core]    = readout[core].col_ready;
    assign readout[core].col          = readout_col[core];
    assign readout_crc_valid[core]    = readout[core].crc_valid;
    assign readout_crc_pass[core]     = readout[core].crc_pass;
    assign readout[core].done_valid   = readout_done_valid[core];
    assign readout_done_ready[core]   = readout[core].done_ready;
    assign readout[core].done         = readout_done[core];
  end

  // ===========================================================================
  // Shared ports
  // ===========================================================================

  `ALM_PNR_SLOT_RD_READER_WIRES(unpack_rd, unpack_slot_t)
  `ALM_PNR_SLOT_RD_READER_WIRES(pack_rd, pack_slot_t)
  `ALM_PNR_SLOT_VIEW_MONITOR_WIRES(slot_view)
  `ALM_PNR_STREAM_SINK_WIRES(order, dec_order_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(payload, payload_beat_t)
  `ALM_PNR_STREAM_SOURCE_WIRES(cb_status, cb_status_t)

  alm_crc_deseg u_crc_deseg (
      .clk      (clk),
      .rst_n    (rst_n),
      .crc_rd   (crc_rd),
      .unpack_rd(unpack_rd),
      .pack_rd  (pack_rd),
      .slot_view(slot_view),
      .readout  (readout),
      .order    (order),
      .payload  (payload),
      .cb_status(cb_status)
  );

endmodule
