// =============================================================================
// alm_deseg_order.sv : per-core CB queues popped in dispatch order
// =============================================================================

module alm_deseg_order
  import alm_pkg::*;
  import alm_out_pkg::*;
#(
    localparam int CountW = $clog2(CORE_ENTRIES + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // decisions that take an entry, one per core
    input  logic              [DEC_CORES-1:0] entry_valid,
    output logic              [DEC_CORES-1:0] entry_ready,
    input  deseg_cb_t         [DEC_CORES-1:0] entry,
    // dispatch order of the tokens
           alm_stream_if.sink                 order,
    // oldest token to the unpacker
    output logic                              cb_valid,
    input  logic                              cb_ready,
    output deseg_cb_t                         cb
);

  // ===========================================================================
  // Next token in dispatch order
  // ===========================================================================

  // Only the core of the token is kept. Its job and CB travel with the entry.
  logic              next_valid;
  logic [CORE_W-1:0] selected;
  logic              take;

  assign take        = cb_valid && cb_ready;
  assign order.ready = rst_n && (!next_valid || take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else if (order.ready) begin
      next_valid <= order.valid;
    end
  end

  // A one-core build has a core field of one bit that is always zero
  if (DEC_CORES > 1) begin : g_select
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        selected <= '0;
      end else if (order.valid && order.ready) begin
        selected <= order.data.core;
      end
    end
  end else begin : g_single
    assign selected = '0;
  end

  // ===========================================================================
  // Core queues
  // ===========================================================================

  logic      [DEC_CORES-1:0]             head_valid;
  logic      [DEC_CORES-1:0]             head_ready;
  deseg_cb_t [DEC_CORES-1:0]             head;
  logic      [DEC_CORES-1:0][CountW-1:0] entry_count;

  for (genvar core = 0; core < DEC_CORES; core++) begin : g_queue
    alm_fifo #(
        .WIDTH($bits(deseg_cb_t)),
        .DEPTH(CORE_ENTRIES)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (entry_valid[core]),
        .in_ready (entry_ready[core]),
        .in_data  (entry[core]),
        .out_valid(head_valid[core]),
        .out_ready(head_ready[core]),
        .out_data (head[core]),
        .count    (entry_count[core])
    );

    assign head_ready[core] = take && (selected == CORE_W'(core));
  end

  // Read by the bound checker only, with the job and CB of each token
  logic unused_checked;
  assign unused_checked = ^{entry_count, order.data};

  // ===========================================================================
  // Head of the named core
  // ===========================================================================

  if (DEC_CORES > 1) begin : g_head_select
    assign cb_valid = next_valid && head_valid[selected];
    assign cb       = head[selected];
  end else begin : g_head_single
    assign cb_valid = next_valid && head_valid[0];
    assign cb       = head[0];
  end

endmodule
