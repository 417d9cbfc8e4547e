// =============================================================================
// alm_rr_row_start_sva.sv : row start range checks for rate recovery
// =============================================================================

module alm_rr_row_start_sva
  import alm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              setup,
    input logic              setup_first,
    input logic [ NCB_W-1:0] gen_q,
    input logic [ NCB_W-1:0] row_offset,
    input logic [ NCB_W-1:0] ncb_free,
    input logic              load_valid,
    input logic [WORD_W-1:0] load_word,
    input logic [  ZC_W-1:0] load_lane,
    input logic [  ZC_W-1:0] zc
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  function automatic int unsigned next_start(int unsigned q, int unsigned step, int unsigned size);
    return (q + step) % size;
  endfunction

  // verilog_format: off

  // Job setup has already wrapped q0, so the first row starts inside the buffer
  a_q0_range   : assert property (setup_first |-> gen_q < ncb_free);

  // Each later row starts E/Qm positions on, modulo the filler-free buffer
  a_row_step   : assert property (history_clean(1) && setup && !setup_first |->
      32'(gen_q) == next_start($past(gen_q), $past(row_offset), ncb_free));

  // The division leaves a lane below Zc and a word inside the buffer
  a_load_lane  : assert property (load_valid |-> load_lane < zc);
  a_load_word  : assert property (load_valid |-> load_word < WORD_W'(CB_WORDS));

  // verilog_format: on

endmodule
