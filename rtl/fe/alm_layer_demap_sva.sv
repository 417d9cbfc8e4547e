// =============================================================================
// alm_layer_demap_sva.sv : framing and handshake checks for the layer demapper
// =============================================================================

module alm_layer_demap_sva
  import alm_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                    [AXIS_DATA_W-1:0] s_axis_tdata,
    input logic                    [AXIS_USER_W-1:0] s_axis_tuser,
    input logic                                      s_axis_tlast,
    input logic                                      s_axis_tvalid,
    input logic                                      s_axis_tready,
          alm_slot_if.reader                         slots,
          alm_slot_view_if.monitor                   slot_view,
    input logic                                      out_valid,
    input logic                                      out_ready,
    input sym_beat_t                                 out_data,
    input logic                                      flag_valid,
    input job_tag_t                                  flag_job,
    input status_t                                   flag_flags,
    input logic                                      done_valid,
    input job_tag_t                                  done_job,
    input logic                                      second_beat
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
  logic                    out_padding;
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

  // REs and beats sent for the open job and the tag the next job must carry.
  // Once a padding beat has left, every later beat of the job is padding.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_res     <= '0;
      out_second  <= 1'b0;
      out_padding <= 1'b0;
      next_job    <= '0;
    end else if (out_take) begin
      out_res     <= out_data.last ? '0 : (out_res + NRE_W'(out_re_end));
      out_second  <= !out_data.last && out_two_beats && !out_second;
      out_padding <= !out_data.last && out_data.pad;
      open_job    <= out_data.job;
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

  // Tag of the next packet end
  job_tag_t              done_next;
  logic     [SLOT_W-1:0] done_slot;
  logic                  done_rejected;
  job_tag_t              done_ahead;
  logic                  out_job_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_next <= '0;
    end else if (done_valid) begin
      done_next <= tag_next(done_job);
    end
  end

  assign done_slot = tag_slot(done_job);
  assign done_rejected = slot_view.param[done_slot].param_err
                         || slot_view.param[done_slot].no_record;

  // The packet end of the output job is reported now or was reported earlier,
  // when done_next is one to eight tags past it.
  assign done_ahead = done_next - out_data.job;
  assign out_job_done  = (done_valid && (done_job == out_data.job))
                         || ((done_ahead != '0) && (done_ahead <= job_tag_t'(JOB_SLOTS)));

  // Flags raised so far for the job of the last flag pulse. They are dropped
  // when that job's last beat leaves, because the job sixteen tags on carries
  // the same tag and may be flagged again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_flags     <= '0;
      job_flags_tag <= '0;
    end else if (flag_valid) begin
      job_flags_tag <= flag_job;
      job_flags     <= ((flag_job == job_flags_tag) ? job_flags : '0) | flag_flags;
    end else if (out_take && out_data.last && (out_data.job == job_flags_tag)) begin
      job_flags <= '0;
    end
  end

  // Jobs flagged short whose last beat has not left
  logic [2**SEQ_W-1:0] short_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_seen <= '0;
    end else begin
      if (out_take && out_data.last) begin
        short_seen[out_data.job] <= 1'b0;
      end
      if (flag_valid && flag_flags[FLAG_IN_SHORT]) begin
        short_seen[flag_job] <= 1'b1;
      end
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
  a_reset_quiet    : assert property (disable iff (1'b0) reset_settled |-> !s_axis_tready);

  // ---------------------------------------------------------------------------
  // REs per job
  // ---------------------------------------------------------------------------

  a_out_live       : assert property (out_valid |-> tag_live(out_data.job, slots.ready, slots.lap));
  a_out_accepted   : assert property (out_valid |-> !slot_view.param[out_slot].param_err
                                                    && !slot_view.param[out_slot].no_record);
  a_out_symbols    : assert property (out_valid |-> out_data.count == out_symbols);
  a_out_one_zero   : assert property (out_valid && (out_data.count == 2'd1)
                                      |-> (out_data.sample_i[1] == '0) && (out_data.sample_q[1] == '0));
  a_out_odd_scale  : assert property (out_valid && (out_layers_minus_1 == 2'd2) && out_second
                                      |-> out_data.scale[1] == '0);
  a_out_re_bound   : assert property (out_valid |-> out_res < slot_view.param[out_slot].n_re);
  a_out_last       : assert property (out_valid |-> out_data.last
                                                    == ((out_res == slot_view.param[out_slot].n_re - 1'b1)
                                                        && out_re_end));
  a_out_job_open   : assert property (out_valid && ((out_res != '0) || out_second)
                                      |-> out_data.job == open_job);
  a_out_job_order  : assert property (out_valid && (out_res == '0) && !out_second
                                      |-> order_ok[out_data.job]);

  // ---------------------------------------------------------------------------
  // Padding
  // ---------------------------------------------------------------------------

  a_pad_zero       : assert property (out_valid && out_data.pad
                                      |-> (out_data.sample_i == '0) && (out_data.sample_q == '0)
                                          && (out_data.scale == '0));
  a_pad_short      : assert property (out_valid && out_data.pad
                                      |-> short_seen[out_data.job]);
  a_pad_to_end     : assert property (out_valid && out_padding |-> out_data.pad);
  c_pad            : cover property (out_take && out_data.pad);
  c_pad_one_layer  : cover property (out_take && out_data.pad && (out_layers_minus_1 == 2'd0));
  c_gain           : cover property (out_take && !out_data.pad && (out_layers_minus_1 == 2'd0)
                                     && (out_data.scale[1] != '0));

  // ---------------------------------------------------------------------------
  // Packet end
  // ---------------------------------------------------------------------------

  // The slot stays set up until its packet end, so the tag is still live
  a_done_live      : assert property (done_valid |-> tag_live(done_job, slots.ready, slots.lap));
  a_done_order     : assert property (done_valid |-> done_job == done_next);
  a_done_before_out: assert property (out_take && out_data.last |-> out_job_done);
  c_done_rejected  : cover property (done_valid && done_rejected);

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
