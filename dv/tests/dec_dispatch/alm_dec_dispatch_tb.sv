// =============================================================================
// alm_dec_dispatch_tb.sv : flat-port test wrapper for the decoder dispatch
// =============================================================================

// The pool side (dec_token_*, dec_col_*) and the order FIFO are flat. Each
// per-core port is a packed vector with core c in slice c.
module alm_dec_dispatch_tb
  import alm_pkg::*;
#(
    localparam int TokenW = $bits(cb_token_t),
    localparam int OrderW = $bits(dec_order_t),
    localparam int LlrsW  = P * LLR_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // pool
    input  logic                             dec_token_valid,
    output logic                             dec_token_ready,
    input  logic [   TokenW-1:0]             dec_token_data,
    output logic                             dec_col_req,
    output logic [    BUF_W-1:0]             dec_col_req_buffer,
    output logic [    COL_W-1:0]             dec_col_req_column,
    input  logic                             dec_col_rsp_valid,
    input  logic [    LlrsW-1:0]             dec_col_rsp_llr,
    output logic                             dec_col_release_valid,
    output logic [    BUF_W-1:0]             dec_col_release_buffer,
    // cores
    output logic [DEC_CORES-1:0]             core_token_valid,
    input  logic [DEC_CORES-1:0]             core_token_ready,
    output logic [DEC_CORES-1:0][TokenW-1:0] core_token_data,
    input  logic [DEC_CORES-1:0]             core_req,
    input  logic [DEC_CORES-1:0][ BUF_W-1:0] core_req_buffer,
    input  logic [DEC_CORES-1:0][ COL_W-1:0] core_req_column,
    output logic [DEC_CORES-1:0]             core_rsp_valid,
    output logic [DEC_CORES-1:0][ LlrsW-1:0] core_rsp_llr,
    input  logic [DEC_CORES-1:0]             core_release_valid,
    input  logic [DEC_CORES-1:0][ BUF_W-1:0] core_release_buffer,
    // order FIFO
    output logic                             order_valid,
    input  logic                             order_ready,
    output logic [   OrderW-1:0]             order_data
);

  alm_stream_if #(
      .T(cb_token_t)
  ) dec_token (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(cb_token_t)
  ) core_token[DEC_CORES] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_stream_if #(
      .T(dec_order_t)
  ) order (
      .clk  (clk),
      .rst_n(rst_n)
  );
  alm_cbb_col_if dec_col ();
  alm_cbb_col_if core_col[DEC_CORES] ();

  // Pool side
  assign dec_token.valid        = dec_token_valid;
  assign dec_token.data         = dec_token_data;
  assign dec_token_ready        = dec_token.ready;
  assign dec_col_req            = dec_col.req;
  assign dec_col_req_buffer     = dec_col.req_buffer;
  assign dec_col_req_column     = dec_col.req_column;
  assign dec_col.rsp_valid      = dec_col_rsp_valid;
  assign dec_col.rsp_llr        = dec_col_rsp_llr;
  assign dec_col_release_valid  = dec_col.release_valid;
  assign dec_col_release_buffer = dec_col.release_buffer;

  // Cores
  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    assign core_token_valid[c]        = core_token[c].valid;
    assign core_token_data[c]         = core_token[c].data;
    assign core_token[c].ready        = core_token_ready[c];
    assign core_col[c].req            = core_req[c];
    assign core_col[c].req_buffer     = core_req_buffer[c];
    assign core_col[c].req_column     = core_req_column[c];
    assign core_rsp_valid[c]          = core_col[c].rsp_valid;
    assign core_rsp_llr[c]            = core_col[c].rsp_llr;
    assign core_col[c].release_valid  = core_release_valid[c];
    assign core_col[c].release_buffer = core_release_buffer[c];
  end

  // Order FIFO
  assign order_valid = order.valid;
  assign order_data  = order.data;
  assign order.ready = order_ready;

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
