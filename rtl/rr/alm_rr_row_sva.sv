// =============================================================================
// alm_rr_row_sva.sv : flush queue checks for one rate recovery row
// =============================================================================

module alm_rr_row_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] fifo_count,
    input logic       fifo_write,
    input logic       fifo_read,
    input logic [1:0] pushes,
    input logic       close,
    input logic       final_valid
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // Two entries at most, never read empty, never written past full
  a_queue_count : assert property (fifo_count <= 2'd2);
  a_queue_read  : assert property (fifo_read |-> fifo_count != 2'd0);
  a_queue_room  : assert property (fifo_write |-> 3'(fifo_count) + 3'(pushes) <= 3'd2);

  // The previous CB's final word has left before the next one is taken
  a_final_free  : assert property (close && fifo_write |-> !final_valid);

  // verilog_format: on

endmodule
