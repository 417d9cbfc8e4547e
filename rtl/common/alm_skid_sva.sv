// =============================================================================
// alm_skid_sva.sv : handshake checks for alm_skid
// =============================================================================

module alm_skid_sva #(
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
  a_out_stable   : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // The skid register is only used behind a stalled output
  a_skid_behind  : assert property (skid_valid |-> out_valid);
  a_ready_skid   : assert property (in_ready == !skid_valid);

  // Input arriving while the skid word drains is refused, never dropped
  a_skid_held    : assert property (skid_valid && !out_ready |=> skid_valid && $stable(skid_data));

  // Reset state
  a_reset_idle   : assert property (disable iff (1'b0) clock_low && rst_n === 1'b0 |=> !out_valid && in_ready);

  // verilog_format: on

endmodule
