// =============================================================================
// alm_out_dma_sva.sv : checks for the output DMA
// =============================================================================

module alm_out_dma_sva
  import alm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // write channels
    input logic                       aw_valid,
    input logic                       aw_ready,
    input logic      [AXI_ADDR_W-1:0] aw_addr,
    input logic      [ AXI_LEN_W-1:0] aw_len,
    input logic                       w_valid,
    input logic                       w_ready,
    input logic      [AXI_DATA_W-1:0] w_data,
    input logic      [AXI_STRB_W-1:0] w_strb,
    input logic                       w_last,
    input logic                       b_valid,
    input logic                       b_ready,
    // payload and status intake
    input logic                       payload_valid,
    input logic                       payload_ready,
    input job_tag_t                   payload_job,
    input logic      [           3:0] payload_bytes,
    input logic                       payload_last,
    input logic                       status_valid,
    input logic                       status_ready,
    input job_tag_t                   status_job,
    input logic      [      CB_W-1:0] status_cb,
    input logic                       status_last_cb,
    input logic                       uci_valid,
    input logic                       uci_ready,
    input uci_done_t                  uci_data,
    input job_tag_t                   front_tag,
    input logic      [     TBS_W-4:0] front_bytes,
    // issue state
    input logic                       issue_payload,
    input logic                       issue_record,
    input job_tag_t                   issue_job,
    input logic      [           4:0] line_count,
    input logic                       pend_out_valid,
    input logic                       rec_grant,
    input job_tag_t                   rec_tag,
    // retirement
    input logic                       retire_valid,
    input job_tag_t                   retire_job
);

  localparam int PageBytes = 4096;
  localparam int LineBytes = AXI_DATA_W / 8;
  localparam int ByteCntW = TBS_W - 3;

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic aw_fire;
  logic w_fire;
  logic payload_fire;
  logic status_fire;
  logic uci_fire;

  assign uci_fire     = uci_valid && uci_ready;
  assign aw_fire      = aw_valid && aw_ready;
  assign w_fire       = w_valid && w_ready;
  assign payload_fire = payload_valid && payload_ready;
  assign status_fire  = status_valid && status_ready;

  // ===========================================================================
  // Shadow counters
  // ===========================================================================

  logic     [ AXI_LEN_W:0] beats_owed;
  logic     [ByteCntW-1:0] job_bytes;
  logic     [    CB_W-1:0] next_cb;
  job_tag_t                next_record;
  job_tag_t                next_retire;
  job_tag_t                next_uci;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_uci    <= '0;
      beats_owed  <= '0;
      job_bytes   <= '0;
      next_cb     <= '0;
      next_record <= '0;
      next_retire <= '0;
    end else begin
      beats_owed <= beats_owed + (aw_fire ? (AXI_LEN_W + 1)'(aw_len) + 1'b1 : '0)
                    - (AXI_LEN_W + 1)'(w_fire);
      if (payload_fire) begin
        job_bytes <= payload_last ? '0 : job_bytes + ByteCntW'(payload_bytes);
      end
      if (status_fire) begin
        next_cb <= status_last_cb ? '0 : next_cb + 1'b1;
      end
      if (aw_fire && issue_record) begin
        next_record <= tag_next(issue_job);
      end
      if (retire_valid) begin
        next_retire <= tag_next(retire_job);
      end
      if (uci_fire) begin
        next_uci <= tag_next(next_uci);
      end
    end
  end

  // verilog_format: off

  // ===========================================================================
  // AXI write channels
  // ===========================================================================

  a_aw_hold        : assert property (aw_valid && !aw_ready
                                      |=> aw_valid && $stable(aw_addr) && $stable(aw_len));
  a_w_hold         : assert property (w_valid && !w_ready
                                      |=> w_valid && $stable(w_data) && $stable(w_strb)
                                          && $stable(w_last));
  a_burst_length   : assert property (aw_valid |-> aw_len < AXI_LEN_W'(BURST_BEATS));
  a_beat_aligned   : assert property (aw_valid |-> aw_addr[$clog2(LineBytes)-1:0] == '0);
  a_no_4k_crossing : assert property (aw_valid |-> 32'(aw_addr[11:0])
                                                   + (32'(aw_len) + 1) * LineBytes <= PageBytes);
  a_data_buffered  : assert property (aw_valid && issue_payload
                                      |-> line_count > 5'(aw_len));
  a_w_follows_aw   : assert property (aw_fire |=> w_valid);
  a_w_after_aw     : assert property (w_valid |-> beats_owed != '0 || aw_fire);
  a_w_last         : assert property (w_fire |-> w_last == (beats_owed == 1));
  a_b_expected     : assert property (b_valid |-> pend_out_valid);
  a_b_ready        : assert property (b_ready |-> pend_out_valid);

  // ===========================================================================
  // Intake
  // ===========================================================================

  a_payload_job    : assert property (payload_fire |-> payload_job == front_tag);
  a_full_beats     : assert property (payload_fire && !payload_last |-> payload_bytes == 4'd8);
  a_job_bytes      : assert property (payload_fire && payload_last
                                      |-> job_bytes + ByteCntW'(payload_bytes)
                                          == front_bytes);
  a_status_job     : assert property (status_fire |-> status_job == front_tag);
  a_status_order   : assert property (status_fire |-> status_cb == next_cb);

  // ===========================================================================
  // Records and retirement in job order
  // ===========================================================================

  a_record_order   : assert property (aw_fire && issue_record
                                      |-> (issue_job - next_record) < SEQ_W'(JOB_SLOTS));
  a_retire_order   : assert property (retire_valid |-> retire_job == next_retire);

  // ===========================================================================
  // UCI reports
  // ===========================================================================

  a_uci_stable     : assert property (uci_valid && !uci_ready |=> uci_valid && $stable(uci_data));
  a_uci_order      : assert property (uci_fire |-> uci_data.job == next_uci);
  a_uci_own_job    : assert property (uci_fire |-> uci_data.job == rec_tag);
  a_record_waits   : assert property (rec_grant |-> next_uci == tag_next(rec_tag));

  c_uci_late       : cover property (uci_fire ##1 rec_grant);
  c_uci_early      : cover property (uci_fire ##[4:$] rec_grant);
  c_uci_error      : cover property (uci_fire && uci_data.wr_err);

  // verilog_format: on

  // ===========================================================================
  // Retirement sequence (also proven formally)
  // ===========================================================================

  job_tag_t retire_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_expected <= '0;
    end else if (retire_valid) begin
      retire_expected <= tag_next(retire_expected);
    end
  end

  // Each job retires once, in job order, none skipped
  a_retire_sequence :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       retire_valid |-> retire_job == retire_expected);

endmodule
