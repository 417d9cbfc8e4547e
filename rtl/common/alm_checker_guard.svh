// =============================================================================
// alm_checker_guard.svh : random-start guard of the checker modules
// =============================================================================

// The simulator may show a rising edge at time zero from the random start
// state, before any register was reset, so every check takes only the edges
// that follow a low clock. Outputs held in reset are checked once such an edge
// has reset the registers (reset_taken).
bit clock_low   = 1'b0;
bit reset_taken = 1'b0;
always @(negedge clk) clock_low <= 1'b1;
always @(posedge clk) if (clock_low && rst_n === 1'b0) reset_taken <= 1'b1;
default disable iff (rst_n !== 1'b1 || !clock_low);

// -----------------------------------------------------------------------------
// History since reset
// -----------------------------------------------------------------------------

// Edges with rst_n high since the last edge with rst_n low, saturating. As a
// sampled value it counts the past samples taken after the reset, so a
// property whose sampled-value functions look d edges back is held off with
// history_clean(d) while one of them still predates the reset.
bit [7:0] history_edges = '0;

always @(posedge clk) begin
  if (clock_low && rst_n !== 1'b1) begin
    history_edges <= '0;
  end else if (reset_taken && history_edges != '1) begin
    history_edges <= history_edges + 1'b1;
  end
end

let history_clean(depth) = int'(history_edges) >= depth;

// -----------------------------------------------------------------------------
// Reset reached the registers
// -----------------------------------------------------------------------------

// Valid and ready outputs are registers, so they are low after the first edge
// with rst_n low, not at it. reset_settled holds from the second such edge.
bit reset_before = 1'b0;

always @(posedge clk) reset_before <= clock_low && rst_n === 1'b0;

let reset_settled = reset_before && rst_n === 1'b0;
