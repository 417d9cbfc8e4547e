// =============================================================================
// alm_unit_cover.sv : unit-level cover points, AXI errors and records
// =============================================================================

// The points are bound into the units, so unit and top-level runs both count.

// =============================================================================
// Descriptor fetch
// =============================================================================

module alm_desc_fetch_cover (
    input logic clk,
    input logic rst_n,
    input logic read_error
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  c_desc_read_error : cover property (read_error);

endmodule

bind alm_desc_fetch alm_desc_fetch_cover u_alm_desc_fetch_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .read_error(desc_rd.r_valid && desc_rd.r_ready && alm_pkg::resp_error(desc_rd.r_resp))
);

// =============================================================================
// HARQ manager
// =============================================================================

module alm_harq_mgr_cover (
    input logic clk,
    input logic rst_n,
    input logic prefetch_error,
    input logic write_back_error
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  c_harq_read_error  : cover property (prefetch_error);
  c_harq_write_error : cover property (write_back_error);

endmodule

bind alm_harq_mgr alm_harq_mgr_cover u_alm_harq_mgr_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .prefetch_error  (u_prefetch.r_fire && alm_pkg::resp_error(harq_rd.r_resp)),
    .write_back_error(u_writeback.b_error)
);

// =============================================================================
// Output DMA
// =============================================================================

module alm_out_dma_cover
  import alm_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    record_issue,
    input status_t record_flags,
    input logic    payload_error,
    input logic    record_error
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // Errors
  c_payload_write_error : cover property (payload_error);
  c_record_write_error  : cover property (record_error);

  // Record flags
  c_flag_tb_crc_ok      : cover property (record_issue && record_flags[FLAG_TB_CRC_OK]);
  c_flag_param_err      : cover property (record_issue && record_flags[FLAG_PARAM_ERR]);
  c_flag_input_short    : cover property (record_issue && record_flags[FLAG_IN_SHORT]);
  c_flag_input_long     : cover property (record_issue && record_flags[FLAG_IN_LONG]);
  c_flag_harq_rd_err    : cover property (record_issue && record_flags[FLAG_HARQ_RD]);
  c_flag_harq_wr_err    : cover property (record_issue && record_flags[FLAG_HARQ_WR]);
  c_flag_harq_lost      : cover property (record_issue && record_flags[FLAG_HARQ_LOST]);
  c_flag_out_wr_err     : cover property (record_issue && record_flags[FLAG_OUT_WR]);
  c_flag_aborted        : cover property (record_issue && record_flags[FLAG_ABORTED]);
  c_flag_new_data       : cover property (record_issue && record_flags[FLAG_NEW_DATA]);

  // verilog_format: on

endmodule

bind alm_out_dma alm_out_dma_cover u_alm_out_dma_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .record_issue (rec_grant && !rec_no_write),
    .record_flags (rec_flags),
    .payload_error(b_fire && (pend_out.kind == WR_PAYLOAD) && alm_pkg::resp_error(b_resp)),
    .record_error (b_fire && (pend_out.kind == WR_RECORD) && alm_pkg::resp_error(b_resp))
);

// =============================================================================
// LDPC sequencer
// =============================================================================

module alm_ldpc_seq_cover (
    input logic clk,
    input logic rst_n,
    input logic scoreboard_stall
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  c_scoreboard_stall : cover property (scoreboard_stall);

endmodule

// A layer's read waits while its column's write from an earlier layer is pending
bind alm_ldpc_seq alm_ldpc_seq_cover u_alm_ldpc_seq_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .scoreboard_stall((state == ST_DECODE) && head_valid && head_pending)
);
