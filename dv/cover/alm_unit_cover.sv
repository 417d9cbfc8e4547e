// =============================================================================
// alm_unit_cover.sv : unit-level cover points, AXI errors, records and UCI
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

// =============================================================================
// UCI map
// =============================================================================

module alm_uci_map_cover (
    input logic clk,
    input logic rst_n,
    input logic plan_all_steps
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  c_map_divide_all_steps : cover property (plan_all_steps);

endmodule

// A symbol's plan is queued after a division in every step
bind alm_uci_map alm_uci_map_cover u_alm_uci_map_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .plan_all_steps((plan_state == P_DIVIDE) && plan_push && (divided == '1))
);

// =============================================================================
// UCI writer
// =============================================================================

module alm_uci_segments_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       page_end,
    input logic [3:0] seg_used
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  c_uci_page_end      : cover property (page_end);
  c_uci_four_segments : cover property (seg_used == 4'hf);

  // verilog_format: on

endmodule

module alm_uci_issue_cover
  import alm_pkg::*;
#(
    parameter int PENDING_W = 5
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 partial_line,
    input logic                 write_error,
    input logic [JOB_SLOTS-1:0] abort,
    input logic [PENDING_W-1:0] pending     [JOB_SLOTS]
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic in_flight_abort;

  always_comb begin
    in_flight_abort = 1'b0;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (abort[s] && (pending[s] != '0)) begin
        in_flight_abort = 1'b1;
      end
    end
  end

  // verilog_format: off

  c_uci_partial_line  : cover property (partial_line);
  c_uci_write_error   : cover property (write_error);
  c_uci_abort_pending : cover property (in_flight_abort);

  // verilog_format: on

endmodule

// A segment cut short at the last line of a 4 KB page, and all four segments
// in use
bind alm_uci_segments alm_uci_segments_cover u_alm_uci_segments_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .page_end(write_queue && !write_final
              && (seg_beats[write_seg] != SegCountW'(SEGMENT_BEATS - 1))
              && (class_line[write_class][PageLineW-1:0] == '1)),
    .seg_used(seg_used)
);

// A class whose last line carries fewer than 32 bytes, an error response and
// an abort while the job still owns segments or bursts
bind alm_uci_issue alm_uci_issue_cover #(
    .PENDING_W(PendingW)
) u_alm_uci_issue_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .partial_line(w_valid && w_ready && w_last && (w_strb != '1)),
    .write_error (b_error),
    .abort       (slots.abort),
    .pending     (pending)
);
