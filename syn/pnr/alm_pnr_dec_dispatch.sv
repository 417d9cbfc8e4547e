// =============================================================================
// alm_pnr_dec_dispatch.sv : decoder dispatch with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_dec_dispatch
  import alm_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    `ALM_PNR_STREAM_SINK_PORTS(dec_token, cb_token_t),
    `ALM_PNR_CBB_COL_DECODER_PORTS(dec_col),
    // one token port and one copy port per core
    output logic       [DEC_CORES-1:0]               core_token_valid,
    output cb_token_t  [DEC_CORES-1:0]               core_token_data,
    input  logic       [DEC_CORES-1:0]               core_token_ready,
    input  logic       [DEC_CORES-1:0]               core_col_req,
    input  logic       [DEC_CORES-1:0][   BUF_W-1:0] core_col_req_buffer,
    input  logic       [DEC_CORES-1:0][   COL_W-1:0] core_col_req_column,
    output logic       [DEC_CORES-1:0]               core_col_rsp_valid,
    output logic       [DEC_CORES-1:0][P*LLR_W-1:0]  core_col_rsp_llr,
    input  logic       [DEC_CORES-1:0]               core_col_release_valid,
    input  logic       [DEC_CORES-1:0][   BUF_W-1:0] core_col_release_buffer,
    `ALM_PNR_STREAM_SOURCE_PORTS(order, dec_order_t)
);

  `ALM_PNR_STREAM_SINK_WIRES(dec_token, cb_token_t)
  `ALM_PNR_CBB_COL_DECODER_WIRES(dec_col)
  `ALM_PNR_STREAM_SOURCE_WIRES(order, dec_order_t)

  alm_stream_if #(.T(cb_token_t)) core_token[DEC_CORES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_cbb_col_if core_col[DEC_CORES] ();

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    assign core_token_valid[c]         = core_token[c].valid;
    assign core_token_data[c]          = core_token[c].data;
    assign core_token[c].ready         = core_token_ready[c];
    assign core_col[c].req             = core_col_req[c];
    assign core_col[c].req_buffer      = core_col_req_buffer[c];
    assign core_col[c].req_column      = core_col_req_column[c];
    assign core_col_rsp_valid[c]       = core_col[c].rsp_valid;
    assign core_col_rsp_llr[c]         = core_col[c].rsp_llr;
    assign core_col[c].release_valid   = core_col_release_valid[c];
    assign core_col[c].release_buffer  = core_col_release_buffer[c];
  end

  alm_dec_dispatch u_dec_dispatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .dec_token (dec_token),
      .dec_col   (dec_col),
      .core_token(core_token),
      .core_col  (core_col),
      .order     (order)
  );

endmodule
