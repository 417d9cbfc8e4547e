// =============================================================================
// alm_sb_cover.sv : cover points of the compressed soft-buffer formats
// =============================================================================

// =============================================================================
// Write-back
// =============================================================================

module alm_harq_writeback_cover
  import alm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       cb_start,
    input sb_fmt_t    fmt,
    input logic       line_split,
    input logic       last_beat,
    input logic [4:0] tail_bytes,
    input logic       stopped
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // Formats
  c_wb_fmt_8                : cover property (cb_start && fmt == SB_FMT_8);
  c_wb_fmt_6                : cover property (cb_start && fmt == SB_FMT_6);
  c_wb_fmt_4                : cover property (cb_start && fmt == SB_FMT_4);

  // Lines and beats
  c_wb_line_split_6         : cover property (line_split && fmt == SB_FMT_6);
  c_wb_partial_beat_6       : cover property (last_beat && fmt == SB_FMT_6
                                              && (tail_bytes == 5'd8 || tail_bytes == 5'd16));
  c_wb_three_quarter_beat_6 : cover property (last_beat && fmt == SB_FMT_6 && tail_bytes == 5'd24);
  c_wb_partial_beat_4       : cover property (last_beat && fmt == SB_FMT_4 && tail_bytes == 5'd16);

  // Errors
  c_wb_stop_compressed      : cover property (stopped && fmt != SB_FMT_8);

  // verilog_format: on

endmodule

// A line is split when its bytes run past the bursts started so far. A 6-bit
// CB that ends a quarter or half into its last beat has a last line that also
// completes the beat before, so the partial beat is flushed a cycle later.
// One that ends three quarters in sends the partial beat with its last line.
// A stop counts while the CB still has bursts to start.
bind alm_harq_writeback alm_harq_writeback_cover u_alm_harq_writeback_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .cb_start  (wb_state == WB_SETUP),
    .fmt       (wb_fmt),
    .line_split(wb_read_fire && ((wb_room + (wb_burst_start ? BURST_BYTES : 0)) < int'(wb_line_bytes))),
    .last_beat (pack_valid && pack_last),
    .tail_bytes(5'(cb_bytes)),
    .stopped   ((wb_state == WB_READ) && wb_stop && (wb_bytes_left != '0))
);

// =============================================================================
// Prefetch
// =============================================================================

module alm_harq_prefetch_cover
  import alm_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    cb_start,
    input sb_fmt_t fmt,
    input logic    read_error,
    input logic    r_held
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  c_prefetch_fmt_8            : cover property (cb_start && fmt == SB_FMT_8);
  c_prefetch_fmt_6            : cover property (cb_start && fmt == SB_FMT_6);
  c_prefetch_fmt_4            : cover property (cb_start && fmt == SB_FMT_4);
  c_prefetch_error_compressed : cover property (read_error && fmt != SB_FMT_8);
  c_prefetch_r_held           : cover property (r_held && fmt != SB_FMT_8);

  // verilog_format: on

endmodule

// R is offered while the unpacker keeps RREADY low, holding a beat and a
// whole line split from the one before
bind alm_harq_prefetch alm_harq_prefetch_cover u_alm_harq_prefetch_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .cb_start  ((fill_state == FILL_CLEAR) && fill_prefetch && !fill_skip),
    .fmt       (fill_fmt),
    .read_error(r_fire_error),
    .r_held    ((fill_state == FILL_READ) && harq_rd.r_valid && !unpack_ready
                && u_unpack.held_valid && u_unpack.from_rest && (u_unpack.beats_left != '0))
);

// =============================================================================
// HARQ classification
// =============================================================================

module alm_harq_table_cover (
    input logic clk,
    input logic rst_n,
    input logic same_data,
    input logic format_change,
    input logic shift_change
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  c_lost_for_format : cover property (same_data && format_change);
  c_lost_for_shift  : cover property (same_data && !format_change && shift_change);

  // verilog_format: on

endmodule

// A retransmission whose geometry matches its context entry, so only the
// stored format or shift makes it new data
bind alm_harq_table alm_harq_table_cover u_alm_harq_table_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .same_data    (classify_stage && !request_new_ctx && stored_valid
                   && (stored.ndi == request.ndi) && (stored.rnti == request.rnti)
                   && (stored.bg2 == request.bg2) && (stored.zc == request.zc)
                   && (stored.c == request.c) && (stored.ncb == request.ncb)),
    .format_change(stored.sb_fmt != request.sb_fmt),
    .shift_change (stored.sb_shift != request.sb_shift)
);

// =============================================================================
// Job setup
// =============================================================================

module alm_job_setup_cover (
    input logic clk,
    input logic rst_n,
    input logic bad_format
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  c_sb_fmt_rejected : cover property (bad_format);

endmodule

bind alm_job_setup alm_job_setup_cover u_alm_job_setup_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .bad_format(slot_write && slot_param.param_err && !slot_param.no_record
                && (slot_param.sb_fmt == alm_pkg::SB_FMT_BAD))
);
