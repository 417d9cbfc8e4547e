// =============================================================================
// alm_tp_cover.sv : transform deprecoder and pi/2-BPSK cover points
// =============================================================================

// =============================================================================
// Engine
// =============================================================================

module alm_tp_engine_cover
  import alm_tp_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      busy,
    input logic      issue_valid,
    input tp_radix_t stage_radix,
    input tp_dim_t   stage_dim,
    input logic      done,
    input logic      done_sat
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // Reset while busy
  // The first reset of a run is passed over, because the engine's busy is
  // random there. The mark is read once reset has gone.
  logic busy_reset = 1'b0;

  always @(posedge clk) begin
    if (reset_taken && (rst_n === 1'b0) && (busy === 1'b1)) begin
      busy_reset <= 1'b1;
    end
  end

  // verilog_format: off

  c_tp_radix_2          : cover property (issue_valid && (stage_radix == TP_RADIX_2));
  c_tp_radix_3          : cover property (issue_valid && (stage_radix == TP_RADIX_3));
  c_tp_radix_4          : cover property (issue_valid && (stage_radix == TP_RADIX_4));
  c_tp_radix_5          : cover property (issue_valid && (stage_radix == TP_RADIX_5));
  c_tp_dim_1            : cover property (issue_valid && (stage_dim == TP_DIM_1));
  c_tp_dim_2            : cover property (issue_valid && (stage_dim == TP_DIM_2));
  c_tp_dim_3            : cover property (issue_valid && (stage_dim == TP_DIM_3));
  c_tp_engine_sat       : cover property (done && done_sat);
  c_tp_reset_while_busy : cover property (busy_reset);

  // verilog_format: on

endmodule

bind alm_tp_engine alm_tp_engine_cover u_alm_tp_engine_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy       (busy),
    .issue_valid(issue_valid),
    .stage_radix(stage_radix),
    .stage_dim  (stage_dim),
    .done       (done),
    .done_sat   (done_sat)
);

// =============================================================================
// Deprecoder
// =============================================================================

module alm_tp_deprecode_cover
  import alm_tp_digits_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            out_claim,
    input logic                            readout_end,
    input logic             [TP_MSC_W-1:0] claimed_last_i,
    input logic             [TP_MSC_W-1:0] held_last_i,
    input logic             [  TP_S_W-1:0] claimed_s,
    input logic                            claimed_pad,
    input logic                            readout_active,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic                            result_sat,
    input logic                            flag_valid,
    input logic                            bypass_waits,
    input tp_buffer_state_t                buffer_state  [3]
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // Last sample of a readout issued in the cycle before
  logic readout_end_q;

  always_ff @(posedge clk) begin
    readout_end_q <= readout_end;
  end

  // verilog_format: off

  c_tp_two_dimensions    : cover property (out_claim && (claimed_s == '0));
  c_tp_three_dimensions  : cover property (out_claim && (claimed_s != '0));
  c_tp_smallest_size     : cover property (out_claim && (claimed_last_i == TP_MSC_W'(11)));
  c_tp_largest_size      : cover property (out_claim && (claimed_last_i == TP_MSC_W'(3239)));
  c_tp_back_to_back_sizes: cover property (out_claim && readout_end_q
                                           && (claimed_last_i != held_last_i));
  c_tp_padded_symbol     : cover property (out_claim && claimed_pad);
  c_tp_output_sat        : cover property (result_sat);
  c_tp_sat_flag          : cover property (flag_valid);
  c_tp_out_backpressure  : cover property (readout_active && out_valid && !out_ready);
  c_tp_bypass_waits      : cover property (bypass_waits);
  c_tp_all_buffers_busy  : cover property ((buffer_state[0] != TP_BUF_FREE)
                                           && (buffer_state[1] != TP_BUF_FREE)
                                           && (buffer_state[2] != TP_BUF_FREE));

  // verilog_format: on

endmodule

// A bypass beat waits while a transform-precoded sample is still inside
bind alm_tp_deprecode alm_tp_deprecode_cover u_alm_tp_deprecode_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .out_claim     (out_claim),
    .readout_end   (u_output.issue && u_output.issue_end),
    .claimed_last_i(u_output.claimed.last_i),
    .held_last_i   (u_output.held.last_i),
    .claimed_s     (ready_fields.s),
    .claimed_pad   (ready_pad),
    .readout_active(u_output.active),
    .out_valid     (sym_out.valid),
    .out_ready     (sym_out.ready),
    .result_sat    (u_output.result_valid && u_output.result_sat),
    .flag_valid    (flag.valid),
    .bypass_waits  (sym_in.valid && !u_input.beat_tp && !tp_idle),
    .buffer_state  (u_buffers.state)
);

// =============================================================================
// Soft demapper, pi/2-BPSK
// =============================================================================

module alm_soft_demap_cover (
    input logic clk,
    input logic rst_n,
    input logic bpsk_take,
    input logic offset_odd,
    input logic packet_odd
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  c_pi2_offset_even   : cover property (bpsk_take && !offset_odd);
  c_pi2_offset_odd    : cover property (bpsk_take && offset_odd);
  c_pi2_beat_odd_start: cover property (bpsk_take && packet_odd);

  // verilog_format: on

endmodule

bind alm_soft_demap alm_soft_demap_cover u_alm_soft_demap_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .bpsk_take (in_take && in_bpsk),
    .offset_odd(slot_rd.fields.scr_offset[0]),
    .packet_odd(packet_odd)
);
