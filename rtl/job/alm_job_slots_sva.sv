// =============================================================================
// alm_job_slots_sva.sv : slot order and unit report checks
// =============================================================================

module alm_job_slots_sva
  import alm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // slot table
    input job_tag_t                   alloc_tag,
    input job_tag_t                   retire_tag,
    input job_tag_t                   free_tag,
    input job_tag_t                   setup_tag,
    input logic       [JOB_SLOTS-1:0] occupied,
    input logic       [JOB_SLOTS-1:0] ready,
    input logic       [JOB_SLOTS-1:0] lap,
    input logic       [JOB_SLOTS-1:0] wb_done,
    input logic       [JOB_SLOTS-1:0] freeing,
    input job_param_t                 param          [JOB_SLOTS],
    input logic                       alloc,
    input logic                       setup_write,
    // unit reports
    input logic                       retire_valid,
    input job_tag_t                   retire_job,
    input logic                       done_valid,
    input job_tag_t                   done_job,
    input logic                       fe_flag_valid,
    input job_tag_t                   fe_flag_job,
    input logic                       harq_flag_valid,
    input job_tag_t                   harq_flag_job,
    input logic                       tp_flag_valid,
    input job_tag_t                   tp_flag_job
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // Results are formed as signals so that the assertions see sampled values
  logic retire_live;
  logic done_live;
  logic fe_live;
  logic harq_live;
  logic tp_live;
  logic retire_has_cbs;

  assign retire_live    = tag_live(retire_job, ready, lap);
  assign done_live      = tag_live(done_job, ready, lap);
  assign fe_live        = tag_live(fe_flag_job, ready, lap);
  assign harq_live      = tag_live(harq_flag_job, ready, lap);
  assign tp_live        = tag_live(tp_flag_job, ready, lap);
  assign retire_has_cbs = (param[tag_slot(retire_job)].c != '0);

  // Retirement and packet end of each slot's job, from the reports alone
  logic [JOB_SLOTS-1:0] retire_seen;
  logic [JOB_SLOTS-1:0] packet_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_seen <= '0;
      packet_seen <= '0;
    end else begin
      if (alloc) begin
        retire_seen[tag_slot(alloc_tag)] <= 1'b0;
      end
      if (setup_write) begin
        packet_seen[tag_slot(setup_tag)] <= 1'b0;
      end
      if (retire_valid) begin
        retire_seen[tag_slot(retire_job)] <= 1'b1;
      end
      if (done_valid) begin
        packet_seen[tag_slot(done_job)] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot order
  // ---------------------------------------------------------------------------

  a_slots_bounded :
  assert property (job_tag_t'(alloc_tag - free_tag) <= job_tag_t'(JOB_SLOTS));

  a_retire_behind_alloc :
  assert property (job_tag_t'(retire_tag - free_tag) <= job_tag_t'(alloc_tag - free_tag));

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

  a_free_in_order :
  assert property ((freeing != '0) |-> freeing == (JOB_SLOTS'(1) << tag_slot(free_tag)));

  // ---------------------------------------------------------------------------
  // Slot hold until the packet end
  // ---------------------------------------------------------------------------

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_hold
    a_free_after_packet :
    assert property (history_clean(1) && $fell(occupied[s]) |-> packet_seen[s]);
    a_free_after_retire :
    assert property (history_clean(1) && $fell(occupied[s]) |-> retire_seen[s]);
    c_held_after_retire :
    cover property (retire_seen[s] && occupied[s] && !packet_seen[s]);
  end

  a_done_live :
  assert property (done_valid |-> done_live);

  // A job with CBs needs its whole packet before it can finish
  a_packet_before_cb_retire :
  assert property (retire_valid && retire_has_cbs |-> packet_seen[tag_slot(retire_job)]);

  // ---------------------------------------------------------------------------
  // Unit reports
  // ---------------------------------------------------------------------------

  a_fe_flag_live :
  assert property (fe_flag_valid |-> fe_live);

  a_harq_flag_live :
  assert property (harq_flag_valid |-> harq_live);

  a_tp_flag_live :
  assert property (tp_flag_valid |-> tp_live);

endmodule
