// =============================================================================
// alm_ldpc_dp_sva.sv : memory port and write-phase checks for alm_ldpc_dp
// =============================================================================

module alm_ldpc_dp_sva
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic check_read_next,
    input logic check_write_next,
    input logic form,
    input logic phase_active,
    input logic copy_stage_valid,
    input logic store_valid,
    input logic read_valid,
    input logic copy_valid
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // The check memory has one port, and the sequencer keeps reads off writes
  a_check_port      : assert property (!(check_read_next && check_write_next));

  // Write phases never overlap
  a_phase_serial    : assert property (form |-> !phase_active);

  // Copy-in and the write phase never share the posterior write port
  a_write_port      : assert property (!(copy_stage_valid && store_valid));
  a_copy_no_read    : assert property (copy_valid |-> !read_valid);

  // verilog_format: on

endmodule
