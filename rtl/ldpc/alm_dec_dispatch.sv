// =============================================================================
// alm_dec_dispatch.sv : CB token dispatch to the decoder cores
// =============================================================================

module alm_dec_dispatch
  import alm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    alm_stream_if.sink     dec_token,
    alm_cbb_col_if.decoder dec_col,
    alm_stream_if.source   core_token[DEC_CORES],
    alm_cbb_col_if.pool    core_col  [DEC_CORES],
    alm_stream_if.source   order
);

  localparam int OrderCountW = $clog2(ORDER_DEPTH + 1);

  logic       [  DEC_CORES-1:0]            core_ready;
  logic       [  DEC_CORES-1:0]            core_valid;
  logic       [  DEC_CORES-1:0]            core_req;
  logic       [      BUF_W-1:0]            core_req_buffer    [DEC_CORES];
  logic       [      COL_W-1:0]            core_req_column    [DEC_CORES];
  logic       [  DEC_CORES-1:0]            core_release;
  logic       [      BUF_W-1:0]            core_release_buffer[DEC_CORES];
  logic       [  DEC_CORES-1:0]            core_rsp_valid;
  logic       [  DEC_CORES-1:0]            grant;
  logic       [     CORE_W-1:0]            grant_core;
  logic                                    copy_busy;
  logic       [     CORE_W-1:0]            owner;
  logic                                    dispatch_open;
  logic                                    handoff;
  logic                                    order_room;
  logic                                    order_valid;
  dec_order_t                              order_entry;
  logic       [OrderCountW-1:0]            order_count;
  logic       [          P-1:0][LLR_W-1:0] rsp_llr;

  // ---------------------------------------------------------------------------
  // Core ports
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_core
    assign core_ready[c]          = core_token[c].ready;
    assign core_token[c].valid    = core_valid[c];
    assign core_token[c].data     = dec_token.data;

    assign core_req[c]            = core_col[c].req;
    assign core_req_buffer[c]     = core_col[c].req_buffer;
    assign core_req_column[c]     = core_col[c].req_column;
    assign core_release[c]        = core_col[c].release_valid;
    assign core_release_buffer[c] = core_col[c].release_buffer;
    assign core_col[c].rsp_valid  = core_rsp_valid[c];
    assign core_col[c].rsp_llr    = rsp_llr;
  end

  // ---------------------------------------------------------------------------
  // Hand-off
  // ---------------------------------------------------------------------------

  // Lowest-numbered idle core
  always_comb begin
    grant      = '0;
    grant_core = '0;
    for (int c = DEC_CORES - 1; c >= 0; c--) begin
      if (core_ready[c]) begin
        grant      = '0;
        grant[c]   = 1'b1;
        grant_core = CORE_W'(c);
      end
    end
  end

  assign dispatch_open   = rst_n && !copy_busy && order_room;
  assign dec_token.ready = dispatch_open && (core_ready != '0);
  assign core_valid      = (dispatch_open && dec_token.valid) ? grant : '0;
  assign handoff         = dec_token.valid && dec_token.ready;

  // One copy at a time: the owner keeps the pool until it releases the buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_busy <= 1'b0;
      owner     <= '0;
    end else if (handoff) begin
      copy_busy <= 1'b1;
      owner     <= grant_core;
    end else if (dec_col.release_valid) begin
      copy_busy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pool port
  // ---------------------------------------------------------------------------

  always_comb begin
    dec_col.req            = 1'b0;
    dec_col.req_buffer     = '0;
    dec_col.req_column     = '0;
    dec_col.release_valid  = 1'b0;
    dec_col.release_buffer = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      if (owner == CORE_W'(c)) begin
        dec_col.req            = copy_busy && core_req[c];
        dec_col.req_buffer     = core_req_buffer[c];
        dec_col.req_column     = core_req_column[c];
        dec_col.release_valid  = copy_busy && core_release[c];
        dec_col.release_buffer = core_release_buffer[c];
      end
    end
  end

  // The column data fans out to every core, so it is registered here once and
  // the cores are built for a read latency one cycle longer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_rsp_valid <= '0;
    end else begin
      for (int c = 0; c < DEC_CORES; c++) begin
        core_rsp_valid[c] <= dec_col.rsp_valid && (owner == CORE_W'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dec_col.rsp_valid) begin
      rsp_llr <= dec_col.rsp_llr;
    end
  end

  // ---------------------------------------------------------------------------
  // Order FIFO
  // ---------------------------------------------------------------------------

  assign order_entry.core = grant_core;
  assign order_entry.job  = dec_token.data.job;
  assign order_entry.cb   = dec_token.data.cb;

  alm_fifo #(
      .WIDTH       ($bits(dec_order_t)),
      .DEPTH       (ORDER_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (handoff),
      .in_ready (order_room),
      .in_data  (order_entry),
      .out_valid(order_valid),
      .out_ready(order.ready),
      .out_data (order.data),
      .count    (order_count)
  );

  assign order.valid = order_valid && rst_n;

  // The count is read by the checker only
  logic unused_signals;
  assign unused_signals = ^order_count;

endmodule
