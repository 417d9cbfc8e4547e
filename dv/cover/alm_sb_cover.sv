// =============================================================================
// alm_sb_cover.sv : cover points of the compressed soft-buffer formats
// =============================================================================

// =============================================================================
// Write-back
// =============================================================================

module alm_harq_writeback_cover
  import alm_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    cb_start,
    input sb_fmt_t fmt,
    input logic    line_split,
    input logic    flush_beat,
    input logic    three_quarter_beat,
    input logic    half_beat_4,
    input logic    stopped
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
  c_wb_partial_beat_6       : cover property (flush_beat);
  c_wb_three_quarter_beat_6 : cover property (three_quarter_beat);
  c_wb_partial_beat_4       : cover property (half_beat_4);

  // Errors
  c_wb_stop_compressed      : cover property (stopped && fmt != SB_FMT_8);

  // verilog_format: on

endmodule

// A line is split when it starts inside the bursts started so far and runs
// past their end. A burst starts only once the room is used up, so the room
// at a split read is the part of the line before the boundary.
//
// The beat points are taken in the packer, whose format holds until its next
// start, because the write-back samples the next CB's fields while the last
// beats are still leaving. Only a 6-bit line leaves three words, or a carry
// to flush, and only a 4-bit CB ends on two. A 6-bit CB that ends a quarter
// or half into its last beat flushes the partial beat a cycle after the full
// one, and one that ends three quarters in sends it with its last line.
//
// A stop counts while the CB still has bursts to start.
bind alm_harq_writeback alm_harq_writeback_cover u_alm_harq_writeback_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .cb_start          (wb_state == WB_SETUP),
    .fmt               (wb_fmt),
    .line_split        (wb_read_fire && (int'(wb_room) > 0)
                        && (int'(wb_room) < int'(wb_line_bytes))),
    .flush_beat        (u_pack.flush),
    .three_quarter_beat(u_pack.code_valid && u_pack.code_last && (u_pack.total == 3'd3)),
    .half_beat_4       (u_pack.code_valid && u_pack.code_last && (u_pack.total == 3'd2)),
    .stopped           ((wb_state == WB_READ) && wb_stop && (wb_bytes_left != '0))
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
