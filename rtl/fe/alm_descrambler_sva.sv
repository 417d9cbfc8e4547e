// =============================================================================
// alm_descrambler_sva.sv : handshake, jump and LLR count checks
// =============================================================================

module alm_descrambler_sva
  import alm_pkg::*;
#(
    parameter int JUMP_STAGES = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
          alm_slot_if.reader                       slots,
          alm_slot_view_if.monitor                 slot_view,
    input logic                                    in_valid,
    input logic                                    in_ready,
    input llr_beat_t                               in_data,
    input logic                                    tag_valid,
    input logic                                    tag_ready,
    input uci_tag_t                                tag_data,
    input logic                                    out_valid,
    input logic                                    out_ready,
    input llr_tag_beat_t                           out_data,
    input logic                                    take,
    input logic                                    start_take,
    input llr_beat_t                               beat,
    input logic                                    at_start,
    input logic                                    head_ready,
    input job_tag_t                                issue_job,
    input logic                                    issue,
    input logic                                    restart,
    input logic                    [JUMP_STAGES:0] stage_valid,
    input logic                    [JUMP_STAGES:1] stage_open,
    input job_tag_t                [JUMP_STAGES:0] stage_job
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  localparam int CwW = NRE_W + FE_CNT_W;
  localparam int Head = JUMP_STAGES;

  // A waiting first beat finds its jump at the head within this many cycles:
  // a restart of the walk, the issue, and one cycle per stage.
  localparam int JumpBound = JUMP_STAGES + 2;

  logic [  SLOT_W-1:0] in_slot;
  logic [     CwW-1:0] job_llrs;
  logic [     CwW-1:0] expected_llrs;
  logic [FE_CNT_W-1:0] expected_count;
  logic [         1:0] layers_minus_1;
  logic [         1:0] expected_symbols;
  logic                in_second;
  logic                sign_only;
  logic                zero_lanes;
  logic [         3:0] tag_qm;

  assign in_slot = tag_slot(in_data.job);

  // Two symbols a beat, but one with one layer and on every second beat of three
  always_comb begin
    layers_minus_1   = slot_view.param[in_slot].layers_minus_1;
    expected_symbols = 2'd2;
    if ((layers_minus_1 == 2'd0) || ((layers_minus_1 == 2'd2) && in_second)) begin
      expected_symbols = 2'd1;
    end
    expected_count = FE_CNT_W'(slot_view.param[in_slot].qm) * FE_CNT_W'(expected_symbols);
    expected_llrs  = CwW'(slot_view.param[in_slot].n_re) * CwW'(slot_view.param[in_slot].qm)
                   * CwW'({1'b0, layers_minus_1} + 3'd1);
    tag_qm = (tag_data.qm == '0) ? 4'd8 : tag_data.qm;
    sign_only = 1'b1;
    zero_lanes = 1'b1;
    for (int n = 0; n < FE_LLRS; n++) begin
      if ((tag_data.kind != UCI_KIND_NONE) && ((n % int'(tag_qm)) >= 2)
          && (FE_CNT_W'(n) < in_data.count)) begin
        if (beat.llr[n] != '0) begin
          zero_lanes = 1'b0;
        end
      end else if ((beat.llr[n] != in_data.llr[n]) && (beat.llr[n] != -in_data.llr[n])) begin
        sign_only = 1'b0;
      end
    end
  end

  // LLRs of the open job before the current beat, and the beat's place in its RE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_llrs  <= '0;
      in_second <= 1'b0;
    end else if (take) begin
      job_llrs  <= in_data.last ? '0 : job_llrs + CwW'(in_data.count);
      in_second <= !in_data.last && layers_minus_1[1] && !in_second;
    end
  end

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_in_stable    : assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));
  a_tag_stable   : assert property (tag_valid && !tag_ready |=> tag_valid && $stable(tag_data));
  a_out_stable   : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_reset_quiet  : assert property (disable iff (1'b0) reset_settled |-> !in_ready && !tag_ready);

  // ---------------------------------------------------------------------------
  // Jobs and counts
  // ---------------------------------------------------------------------------

  a_start_ready  : assert property (start_take |-> head_ready && (stage_job[Head] == in_data.job));
  a_head_next    : assert property (at_start && in_valid && stage_valid[Head]
                                    |-> stage_job[Head] == in_data.job);
  a_head_bound   : assert property (at_start && in_valid |-> ##[0:JumpBound] head_ready);
  a_issue_live   : assert property (issue |-> tag_live(issue_job, slots.ready, slots.lap)
                                              && !slot_view.param[tag_slot(issue_job)].param_err
                                              && !slot_view.param[tag_slot(issue_job)].no_record);
  a_restart_idle : assert property (restart |-> !issue && !(|stage_valid));
  a_beat_count   : assert property (take |-> in_data.count == expected_count);
  a_beat_symbols : assert property (take |-> in_data.symbols == expected_symbols);
  a_job_llrs     : assert property (take |-> job_llrs + CwW'(in_data.count) <= expected_llrs);
  a_job_last     : assert property (take |-> in_data.last
                                             == (job_llrs + CwW'(in_data.count) == expected_llrs));
  a_pass_fields  : assert property (take |-> (beat.job == in_data.job) && (beat.count == in_data.count)
                                             && (beat.last == in_data.last)
                                             && (beat.symbols == in_data.symbols));
  a_sign_only    : assert property (take |-> sign_only);

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------

  a_tag_paired   : assert property ((tag_valid && tag_ready) == take);
  a_tag_job      : assert property (take |-> tag_data.job == in_data.job);
  a_tag_last     : assert property (take |-> tag_data.last == in_data.last);
  a_tag_qm       : assert property (take |-> tag_data.qm == slot_view.param[in_slot].qm);
  a_tag_kind     : assert property (take |-> tag_data.kind != 2'd3);
  a_zero_lanes   : assert property (take |-> zero_lanes);
  a_out_paired   : assert property (out_valid |-> out_data.tag.job == out_data.beat.job);

  c_tag_waits    : cover property (tag_valid && !in_valid);
  c_beat_waits   : cover property (in_valid && !tag_valid);
  c_kind_one     : cover property (take && (tag_data.kind == UCI_KIND_ONE) && (tag_qm == 4'd8));
  c_kind_two     : cover property (take && (tag_data.kind == UCI_KIND_TWO));

  c_job_start    : cover property (start_take);
  c_start_wait   : cover property (in_valid && at_start && !head_ready);
  c_restart      : cover property (restart);
  c_slots_queued : cover property ($countones(stage_valid) == JOB_SLOTS);

  // ---------------------------------------------------------------------------
  // Jump pipeline
  // ---------------------------------------------------------------------------

  a_load_moves   : assert property (stage_valid[0] |-> stage_open[1]);

  for (genvar s = 1; s <= Head; s++) begin : g_hold
    a_stage_hold : assert property (stage_valid[s] && !stage_open[s]
                                    |=> stage_valid[s] && $stable(stage_job[s]));
  end

  for (genvar s = 0; s <= Head; s++) begin : g_stage
    a_stage_live : assert property (stage_valid[s] |-> tag_live(stage_job[s], slots.ready, slots.lap));
    for (genvar t = s + 1; t <= Head; t++) begin : g_pair
      a_stage_once : assert property (stage_valid[s] && stage_valid[t]
                                      |-> stage_job[s] != stage_job[t]);
    end
  end

  // verilog_format: on

endmodule
