// =============================================================================
// alm_pnr_ldpc.sv : LDPC decoder with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_ldpc
  import alm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    `ALM_PNR_SLOTS_READER_PORTS(slots),
    `ALM_PNR_SLOT_RD_READER_PORTS(slot_rd, ldpc_slot_t),
    `ALM_PNR_STREAM_SINK_PORTS(dec_token, cb_token_t),
    `ALM_PNR_CBB_COL_DECODER_PORTS(dec_col),
    `ALM_PNR_READOUT_DECODER_PORTS(readout)
);

  `ALM_PNR_SLOTS_READER_WIRES(slots)
  `ALM_PNR_SLOT_RD_READER_WIRES(slot_rd, ldpc_slot_t)
  `ALM_PNR_STREAM_SINK_WIRES(dec_token, cb_token_t)
  `ALM_PNR_CBB_COL_DECODER_WIRES(dec_col)
  `ALM_PNR_READOUT_DECODER_WIRES(readout)

  alm_ldpc #(
      .DEC_COL_LATENCY(CORE_COL_LATENCY)
  ) u_ldpc (
      .clk      (clk),
      .rst_n    (rst_n),
      .slots    (slots),
      .slot_rd  (slot_rd),
      .dec_token(dec_token),
      .dec_col  (dec_col),
      .readout  (readout)
  );

endmodule
