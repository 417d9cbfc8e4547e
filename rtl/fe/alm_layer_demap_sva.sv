// =============================================================================
// alm_layer_demap_sva.sv : framing and handshake checks for the layer demapper
// =============================================================================

module alm_layer_demap_sva
  import alm_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic              [AXIS_DATA_W-1:0] s_axis_tdata,
    input logic              [AXIS_USER_W-1:0] s_axis_tuser,
    input logic                                s_axis_tlast,
    input logic                                s_axis_tvalid,
    input logic                                s_axis_tready,
          alm_slot_if.reader                   slots,
          alm_slot_view_if.monitor                 slot_view,
    input logic                                out_valid,
    input logic                                out_ready,
    input sym_beat_t                           out_data,
    input logic                                flag_valid,
    input job_tag_t                            flag_job,
    input status_t                             flag_flags,
    input logic              [  JOB_SLOTS-1:0] seen,
    input logic              [  JOB_SLOTS-1:0] window_lap,
    input logic                                second_beat
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ---------------------------------------------------------------------------
  // Output bookkeeping
  // ---------------------------------------------------------------------------

  logic     [  SLOT_W-1:0] out_slot;
  logic                    out_take;
  logic     [   NRE_W-1:0] out_res;
  logic                    out_second;
  logic     [         1:0] out_layers_minus_1;
  logic                    out_two_beats;
  logic                    out_re_end;
  logic     [         1:0] out_symbols;
  job_tag_t                next_job;
  job_tag_t                open_job;
  logic     [2**SEQ_W-1:0] order_ok;
  status_t                 job_flags;
  job_tag_t                job_flags_tag;

  assign out_slot           = tag_slot(out_data.job);
  assign out_take           = out_valid && out_ready;
  assign out_layers_minus_1 = slot_view.param[out_slot].layers_minus_1;
  assign out_two_beats      = out_layers_minus_1[1];
  assign out_re_end         = !out_two_beats || out_second;

  // Symbols by layer count and beat: 1, 2, 2 then 1, 2 then 2
  always_comb begin
    unique case (out_layers_minus_1)
      2'd0:    out_symbols = 2'd1;
      2'd2:    out_symbols = out_second ? 2'd1 : 2'd2;
      default: out_symbols = 2'd2;
    endcase
  end

  // REs and beats sent for the open job and the tag the next job must carry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_res    <= '0;
      out_second <= 1'b0;
      next_job   <= '0;
    end else if (out_take) begin
      out_res    <= out_data.last ? '0 : (out_res + NRE_W'(out_re_end));
      out_second <= !out_data.last && out_two_beats && !out_second;
      open_job   <= out_data.job;
      if (out_data.last) begin
        next_job <= tag_next(out_data.job);
      end
    end
  end

  // A new job may skip only tags whose live slot holds a rejected job
  always_comb begin
    logic                  blocked;
    logic                  accepted;
    job_tag_t              tag;
    logic     [SLOT_W-1:0] slot;
    blocked  = 1'b0;
    tag      = next_job;
    order_ok = '0;
    for (int k = 0; k < 2 ** SEQ_W; k++) begin
      slot          = tag_slot(tag);
      accepted      = !slot_view.param[slot].param_err && !slot_view.param[slot].no_record;
      order_ok[tag] = !blocked;
      blocked       = blocked || (tag_live(tag, slots.ready, slots.lap) && accepted);
      tag           = tag_next(tag);
    end
  end

  // Whether the job of each slot ahead was rejected, while it was live
  logic [JOB_SLOTS-1:0] window_live;
  logic [JOB_SLOTS-1:0] window_rejected;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      window_live[s] = slots.ready[s] && (slots.lap[s] == window_lap[s]);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (window_live[s]) begin
        window_rejected[s] <= slot_view.param[s].param_err || slot_view.param[s].no_record;
      end
    end
  end

  // Flags raised so far for the job of the last flag pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_flags     <= '0;
      job_flags_tag <= '0;
    end else if (flag_valid) begin
      job_flags_tag <= flag_job;
      job_flags     <= ((flag_job == job_flags_tag) ? job_flags : '0) | flag_flags;
    end
  end

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_in_stable      : assert property (s_axis_tvalid && !s_axis_tready
                                      |=> s_axis_tvalid
                                          && $stable({s_axis_tdata, s_axis_tuser, s_axis_tlast}));
  a_out_stable     : assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_reset_quiet    : assert property (disable iff (1'b0) reset_taken && !rst_n && !$past(rst_n)
                                      |-> !s_axis_tready);

  // ---------------------------------------------------------------------------
  // REs per job
  // ---------------------------------------------------------------------------

  a_out_live       : assert property (out_valid |-> tag_live(out_data.job, slots.ready, slots.lap));
  a_out_accepted   : assert property (out_valid |-> !slot_view.param[out_slot].param_err
                                                    && !slot_view.param[out_slot].no_record);
  a_out_symbols    : assert property (out_valid |-> out_data.count == out_symbols);
  a_out_one_zero   : assert property (out_valid && (out_data.count == 2'd1)
                                      |-> (out_data.sample_i[1] == '0) && (out_data.sample_q[1] == '0)
                                          && (out_data.scale[1] == '0));
  a_out_re_bound   : assert property (out_valid |-> out_res < slot_view.param[out_slot].n_re);
  a_out_last       : assert property (out_valid |-> out_data.last
                                                    == ((out_res == slot_view.param[out_slot].n_re - 1'b1)
                                                        && out_re_end));
  a_out_job_open   : assert property (out_valid && ((out_res != '0) || out_second)
                                      |-> out_data.job == open_job);
  a_out_job_order  : assert property (out_valid && (out_res == '0) && !out_second
                                      |-> order_ok[out_data.job]);

  // Only a rejected job may retire before its packet has been taken
  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_window
    a_retired_rejected : assert property (seen[s] && !window_live[s] |-> window_rejected[s]);
    c_retired_early    : cover property (seen[s] && !window_live[s]);
  end

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------

  a_flag_kind      : assert property (flag_valid |-> (flag_flags != '0)
                                      && ((flag_flags & ~(status_t'(1) << FLAG_IN_SHORT)
                                                      & ~(status_t'(1) << FLAG_IN_LONG)) == '0));
  a_flag_exclusive : assert property (flag_valid && (flag_job == job_flags_tag)
                                      |-> (job_flags & flag_flags) == '0
                                          && !(job_flags[FLAG_IN_SHORT] && flag_flags[FLAG_IN_LONG])
                                          && !(job_flags[FLAG_IN_LONG] && flag_flags[FLAG_IN_SHORT]));

  c_short          : cover property (flag_valid && flag_flags[FLAG_IN_SHORT]);
  c_long           : cover property (flag_valid && flag_flags[FLAG_IN_LONG]);
  c_one_of_three   : cover property (out_take && (out_layers_minus_1 == 2'd2) && out_second);
  c_second_of_four : cover property (out_take && (out_layers_minus_1 == 2'd3) && out_second);
  c_short_half_re  : cover property (flag_valid && flag_flags[FLAG_IN_SHORT] && second_beat);
  c_stall          : cover property (s_axis_tvalid && !s_axis_tready);
  c_back_to_back   : cover property (out_take && out_data.last ##1 out_take);

  // verilog_format: on

endmodule
