// =============================================================================
// alm_fifo_formal.sv : proof harness for FIFO order and occupancy
// =============================================================================

// One input word, picked freely, is followed through the FIFO. The words
// ahead of it are counted down as they leave, and the output word taken when
// none is left ahead must be the picked one.
module alm_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 3,
`ifdef FORMAL_FALL_THROUGH
    parameter bit FALL_THROUGH = 1'b1
`else
    parameter bit FALL_THROUGH = 1'b0
`endif
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  localparam int CountWidth = $clog2(DEPTH + 1);

  logic                  in_ready;
  logic                  out_valid;
  logic [     WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  alm_fifo #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) dut (
      .*
  );

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Occupancy and the picked word
  // ---------------------------------------------------------------------------

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] held;
  logic                  tracking;
  logic                  seen;
  logic [     WIDTH-1:0] picked;
  logic [CountWidth-1:0] ahead;
  logic                  start;
  logic                  picked_out;
  logic                  pop_before;

  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign pop_before = pop && (held != '0);
  assign start      = push && pick && !tracking && !seen;
  // A word pushed into an empty fall-through FIFO can leave in the same cycle
  assign picked_out = pop && (tracking ? (ahead == '0) : (start && held == '0 && !pop_before));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= '0;
      tracking <= 1'b0;
      seen     <= 1'b0;
      ahead    <= '0;
    end else begin
      held <= held + CountWidth'(push) - CountWidth'(pop);
      if (start) begin
        seen   <= 1'b1;
        picked <= in_data;
      end
      if (start && !picked_out) begin
        tracking <= 1'b1;
        ahead    <= held - CountWidth'(pop);
      end else if (tracking && picked_out) begin
        tracking <= 1'b0;
      end else if (tracking && pop) begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Words leave only after they entered, and the count is the occupancy
  a_no_underflow : assert property (@(posedge clk) !rst_n || !pop || held != '0
                                    || (FALL_THROUGH && push));
  a_count        : assert property (@(posedge clk) !rst_n || (count == held && held <= CountWidth'(DEPTH)));

  // The picked word leaves in its place and unchanged
  a_in_order     : assert property (@(posedge clk) !rst_n || !picked_out
                                    || out_data == (tracking ? picked : in_data));
  a_ahead        : assert property (@(posedge clk) !rst_n || !tracking || ahead < held);

endmodule
