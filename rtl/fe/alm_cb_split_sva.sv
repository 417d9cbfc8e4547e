// =============================================================================
// alm_cb_split_sva.sv : CB length and order checks for the CB splitter
// =============================================================================

module alm_cb_split_sva
  import alm_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
          alm_slot_view_if.monitor          slot_view,
    input logic                         in_valid,
    input logic                         in_ready,
    input llr_beat_t                    in_data,
    input logic                         out_valid,
    input logic                         out_ready,
    input cb_beat_t                     out_data,
    input logic                         push,
    input logic                         push_job_last,
    input job_tag_t                     push_job,
    input logic              [CB_W-1:0] push_cb,
    input logic                         push_cb_last
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic     [  SLOT_W-1:0] out_slot;
  logic                    out_take;
  logic     [     E_W-1:0] cb_llrs;
  logic     [     E_W-1:0] cb_e;
  logic     [     E_W-1:0] next_symbol;
  logic                    cb_open;
  logic                    job_open;
  job_tag_t                open_job;
  logic     [    CB_W-1:0] open_cb;
  logic                    open_skip;
  logic     [FE_CNT_W-1:0] beat_llrs;
  logic                    last_cb;

  assign out_slot = tag_slot(out_data.job);
  assign out_take = out_valid && out_ready;
  assign cb_e     = (CB_CNT_W'(out_data.cb) >= slot_view.param[out_slot].first_e1)
                  ? slot_view.param[out_slot].e1 : slot_view.param[out_slot].e0;
  assign last_cb = (CB_CNT_W'(out_data.cb) == slot_view.param[out_slot].c - 1'b1);

  always_comb begin
    beat_llrs = FE_CNT_W'(slot_view.param[out_slot].qm);
    if (out_data.symbols == 2'd2) begin
      beat_llrs = beat_llrs << 1;
    end
  end

  // Position inside the open CB and job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cb_llrs  <= '0;
      cb_open  <= 1'b0;
      job_open <= 1'b0;
    end else if (out_take) begin
      cb_llrs     <= out_data.last ? '0 : cb_llrs + E_W'(beat_llrs);
      cb_open     <= !out_data.last;
      job_open    <= !(out_data.last && last_cb);
      open_job    <= out_data.job;
      open_cb     <= out_data.cb;
      open_skip   <= out_data.skip;
      next_symbol <= out_data.symbol_index + E_W'(out_data.symbols);
    end
  end

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_in_stable    : assert property (in_valid && !in_ready |=> in_valid && $stable(in_data));
  a_out_stable   : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_reset_quiet  : assert property (disable iff (1'b0) reset_settled |-> !in_ready);

  // ---------------------------------------------------------------------------
  // E LLRs per CB, C CBs per job
  // ---------------------------------------------------------------------------

  a_symbols      : assert property (out_valid |-> (out_data.symbols == 2'd1) || (out_data.symbols == 2'd2));
  a_in_count     : assert property (in_valid |-> in_data.count
                                                 == FE_CNT_W'(slot_view.param[tag_slot(in_data.job)].qm)
                                                    * FE_CNT_W'(in_data.symbols));
  a_first        : assert property (out_valid |-> out_data.first == !cb_open);
  a_cb_length    : assert property (out_valid |-> cb_llrs + E_W'(beat_llrs) <= cb_e);
  a_cb_last      : assert property (out_valid |-> out_data.last == (cb_llrs + E_W'(beat_llrs) == cb_e));
  a_cb_bound     : assert property (out_valid |-> CB_CNT_W'(out_data.cb) < slot_view.param[out_slot].c);
  a_job_start    : assert property (out_valid && !job_open |-> out_data.cb == '0);
  a_cb_next      : assert property (out_valid && job_open && !cb_open
                                    |-> (out_data.job == open_job) && (out_data.cb == open_cb + 1'b1));
  a_cb_same      : assert property (out_valid && cb_open
                                    |-> (out_data.job == open_job) && (out_data.cb == open_cb)
                                        && (out_data.skip == open_skip));
  a_symbol_first : assert property (out_valid && !cb_open |-> out_data.symbol_index == '0);
  a_symbol_next  : assert property (out_valid && cb_open |-> out_data.symbol_index == next_symbol);
  a_job_end      : assert property (push |-> push_job_last
                                            == (push_cb_last && (CB_CNT_W'(push_cb)
                                                == slot_view.param[tag_slot(push_job)].c - 1'b1)));

  c_skip         : cover property (out_take && out_data.first && out_data.skip);
  c_three_layers : cover property (out_take && out_data.last && (out_data.symbols == 2'd1)
                                   && (slot_view.param[out_slot].layers_minus_1 == 2'd2));
  c_e1           : cover property (out_take && out_data.last
                                   && (CB_CNT_W'(out_data.cb) >= slot_view.param[out_slot].first_e1)
                                   && (slot_view.param[out_slot].e1 != slot_view.param[out_slot].e0));

  // verilog_format: on

endmodule
