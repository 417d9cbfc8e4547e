// =============================================================================
// alm_harq_mgr_sva.sv : decoder token and flag checks for HARQ
// =============================================================================

module alm_harq_mgr_sva
  import alm_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      enter,
    input logic      dec_push_ready,
    input logic      dec_valid,
    input logic      dec_ready,
    input cb_token_t dec_data,
    input logic      flag_valid
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // Token queue never overflows, and held tokens stay still
  a_enter_room : assert property (enter |-> dec_push_ready);
  a_dec_hold   : assert property (dec_valid && !dec_ready |=> dec_valid && $stable(dec_data));
  c_flag       : cover property (flag_valid);

  // verilog_format: on

endmodule
