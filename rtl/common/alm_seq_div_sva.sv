// =============================================================================
// alm_seq_div_sva.sv : protocol and result checks for alm_seq_div
// =============================================================================

module alm_seq_div_sva #(
    parameter int DIVIDEND_W = 16,
    parameter int DIVISOR_W  = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic [DIVIDEND_W-1:0] dividend,
    input logic [ DIVISOR_W-1:0] divisor,
    input logic                  busy,
    input logic                  done,
    input logic [DIVIDEND_W-1:0] quotient,
    input logic [ DIVISOR_W-1:0] remainder
);

  localparam int ProductWidth = DIVIDEND_W + DIVISOR_W;

  logic [DIVIDEND_W-1:0] dividend_seen;
  logic [ DIVISOR_W-1:0] divisor_seen;

  // Operands of the division in progress
  always_ff @(posedge clk) begin
    if (start && !busy) begin
      dividend_seen <= dividend;
      divisor_seen  <= divisor;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // Protocol
  a_start_idle   : assert property (start |-> !busy);
  a_done_pulse   : assert property (done |=> !done);
  a_done_idle    : assert property (done |-> !busy);
  a_done_follows : assert property ($past(rst_n) && $fell(busy) |-> done);
  a_latency      : assert property (start && !busy |=> busy [*DIVIDEND_W] ##1 done);

  // Result
  a_identity     : assert property (done && (divisor_seen != '0) |->
                                    ProductWidth'(quotient) * ProductWidth'(divisor_seen)
                                    + ProductWidth'(remainder) == ProductWidth'(dividend_seen));
  a_rem_below    : assert property (done && (divisor_seen != '0) |-> remainder < divisor_seen);
  a_div_by_zero  : assert property (done && (divisor_seen == '0) |-> (&quotient));

  // Reset state
  a_reset_idle   : assert property (disable iff (1'b0) clock_low && rst_n === 1'b0 |=> !busy && !done);

  // verilog_format: on

endmodule
