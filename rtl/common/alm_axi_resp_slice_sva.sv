// =============================================================================
// alm_axi_resp_slice_sva.sv : handshake checks for alm_axi_resp_slice
// =============================================================================

module alm_axi_resp_slice_sva #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             skid_valid,
    input logic [WIDTH-1:0] skid_data
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // Output held under backpressure
  a_out_stable    : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // The skid register is only used behind a stalled output, and ready falls
  // only when it fills
  a_skid_behind   : assert property (skid_valid |-> out_valid);
  a_skid_refuses  : assert property (skid_valid |-> !in_ready);
  a_ready_empty   : assert property (!skid_valid && $past(rst_n) === 1'b1 |-> in_ready);

  // Input arriving while the skid word drains is refused, never dropped
  a_skid_held     : assert property (skid_valid && !out_ready |=> skid_valid && $stable(skid_data));

  // Full rate: an accepted word with the output free leaves at the next edge
  a_full_rate     : assert property (in_valid && in_ready && (!out_valid || out_ready)
                                     |=> out_valid && (out_data == $past(in_data)));

  // Reset state, and ready back one edge after reset ends
  a_reset_idle    : assert property (disable iff (1'b0) clock_low && rst_n === 1'b0
                                     |=> !out_valid && !skid_valid && !in_ready);

  // verilog_format: on

endmodule
