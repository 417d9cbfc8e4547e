// =============================================================================
// alm_seq_div.sv : radix-2 restoring sequential divider
// =============================================================================

// Unsigned division, one quotient bit per cycle. A start accepted at edge t
// gives done one cycle after edge t + DIVIDEND_W, and the results hold until
// the next start. start is ignored while busy.
//
// Division by zero needs no special case: every trial subtraction succeeds,
// so the quotient is all ones and the remainder is the dividend's low
// DIVISOR_W bits (zero-extended when the dividend is narrower).
module alm_seq_div #(
    parameter  int DIVIDEND_W = 16,
    parameter  int DIVISOR_W  = 8,
    localparam int CountWidth = $clog2(DIVIDEND_W + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic [DIVIDEND_W-1:0] dividend,
    input  logic [ DIVISOR_W-1:0] divisor,
    output logic                  busy,
    output logic                  done,
    output logic [DIVIDEND_W-1:0] quotient,
    output logic [ DIVISOR_W-1:0] remainder
);

  logic [CountWidth-1:0] steps_left;
  logic [ DIVISOR_W-1:0] divisor_q;
  logic [   DIVISOR_W:0] trial;
  logic                  fits;

  // One restoring step; quotient doubles as the dividend shift register
  assign trial = {remainder, quotient[DIVIDEND_W-1]};
  assign fits  = (trial >= {1'b0, divisor_q});

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      done       <= 1'b0;
      steps_left <= '0;
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        busy       <= 1'b1;
        steps_left <= CountWidth'(DIVIDEND_W);
      end else if (busy) begin
        steps_left <= steps_left - 1'b1;
        if (steps_left == CountWidth'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (start && !busy) begin
      divisor_q <= divisor;
      quotient  <= dividend;
      remainder <= '0;
    end else if (busy) begin
      quotient  <= {quotient[DIVIDEND_W-2:0], fits};
      remainder <= fits ? DIVISOR_W'(trial - {1'b0, divisor_q}) : trial[DIVISOR_W-1:0];
    end
  end

endmodule
