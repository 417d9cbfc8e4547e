// =============================================================================
// alm_job_slots_sva.sv : slot order and unit report checks
// =============================================================================

module alm_job_slots_sva
  import alm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    // slot table
    input job_tag_t                 alloc_tag,
    input job_tag_t                 retire_tag,
    input job_tag_t                 setup_tag,
    input logic     [JOB_SLOTS-1:0] occupied,
    input logic     [JOB_SLOTS-1:0] ready,
    input logic     [JOB_SLOTS-1:0] lap,
    input logic     [JOB_SLOTS-1:0] wb_done,
    input logic                     alloc,
    input logic                     setup_write,
    // unit reports
    input logic                     retire_valid,
    input job_tag_t                 retire_job,
    input logic                     fe_flag_valid,
    input job_tag_t                 fe_flag_job,
    input logic                     harq_flag_valid,
    input job_tag_t                 harq_flag_job
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // Results are formed as signals so that the assertions see sampled values
  logic retire_live;
  logic fe_live;
  logic harq_live;

  assign retire_live = tag_live(retire_job, ready, lap);
  assign fe_live     = tag_live(fe_flag_job, ready, lap);
  assign harq_live   = tag_live(harq_flag_job, ready, lap);

  // ---------------------------------------------------------------------------
  // Slot order
  // ---------------------------------------------------------------------------

  a_slots_bounded :
  assert property (job_tag_t'(alloc_tag - retire_tag) <= job_tag_t'(JOB_SLOTS));

  a_setup_behind_alloc :
  assert property (job_tag_t'(alloc_tag - setup_tag) <= job_tag_t'(alloc_tag - retire_tag));

  a_retire_in_order :
  assert property (retire_valid |-> retire_job == retire_tag);

  a_retire_live :
  assert property (retire_valid |-> retire_live);

  a_retire_after_write_back :
  assert property (retire_valid |-> wb_done[tag_slot(retire_job)]);

  a_alloc_free_slot :
  assert property (alloc |-> !occupied[tag_slot(alloc_tag)]);

  a_setup_allocated :
  assert property (setup_write |-> occupied[tag_slot(setup_tag)] && !ready[tag_slot(setup_tag)]);

  a_ready_occupied :
  assert property ((ready & ~occupied) == '0);

  // ---------------------------------------------------------------------------
  // Unit reports
  // ---------------------------------------------------------------------------

  a_fe_flag_live :
  assert property (fe_flag_valid |-> fe_live);

  a_harq_flag_live :
  assert property (harq_flag_valid |-> harq_live);

endmodule
