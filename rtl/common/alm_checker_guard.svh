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
