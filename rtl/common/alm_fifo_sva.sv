// =============================================================================
// alm_fifo_sva.sv : handshake and occupancy checks for alm_fifo
// =============================================================================

module alm_fifo_sva #(
    parameter  int WIDTH        = 8,
    parameter  int DEPTH        = 4,
    parameter  bit FALL_THROUGH = 1'b0,
    localparam int CountWidth   = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [     WIDTH-1:0] in_data,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     WIDTH-1:0] out_data,
    input logic [CountWidth-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // Occupancy
  a_count_range    : assert property (count <= CountWidth'(DEPTH));
  a_full_not_ready : assert property (in_ready == (count != CountWidth'(DEPTH)));
  a_stored_valid   : assert property ((count != '0) |-> out_valid);
  a_count_step     : assert property ($past(rst_n) |-> (count == $past(count))
                                                    || (count == $past(count) + 1'b1)
                                                    || (count == $past(count) - 1'b1));

  // Output held under backpressure
  a_out_stable     : assert property (out_valid && !out_ready && (count != '0)
                                      |=> out_valid && $stable(out_data));

  // Empty output
  if (!FALL_THROUGH) begin : g_registered
    a_empty_invalid : assert property ((count == '0) |-> !out_valid);
  end

  // Reset state
  a_reset_empty    : assert property (disable iff (1'b0) clock_low && rst_n === 1'b0 |=> (count == '0) && in_ready);

  // verilog_format: on

endmodule
