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
    input logic             skid_ready
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // Output held under backpressure
  a_out_stable    : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // Ready follows the skid register once the port has opened, and falls only
  // when a word arrives behind a stalled output
  a_ready_skid    : assert property ($past(rst_n) === 1'b1 |-> in_ready == skid_ready);
  a_ready_falls   : assert property (in_ready && !(in_valid && out_valid && !out_ready) |=> in_ready);
  a_refuse_held   : assert property (!in_ready && out_valid && !out_ready |=> !in_ready);

  // Nothing is taken without a handshake at the port
  a_no_handshake  : assert property (!out_valid && !(in_valid && in_ready) |=> !out_valid);

  // Full rate: an accepted word with the output free leaves at the next edge
  a_full_rate     : assert property (in_valid && in_ready && (!out_valid || out_ready)
                                     |=> out_valid && (out_data == $past(in_data)));

  // Reset state, and ready back one edge after reset ends
  a_reset_idle    : assert property (disable iff (1'b0) clock_low && rst_n === 1'b0
                                     |=> !out_valid && !in_ready);
  a_ready_back    : assert property (disable iff (1'b0) clock_low && rst_n === 1'b0 ##1 rst_n === 1'b1
                                     |=> in_ready);

  // verilog_format: on

endmodule
