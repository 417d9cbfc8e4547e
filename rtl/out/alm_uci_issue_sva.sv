// =============================================================================
// alm_uci_issue_sva.sv : checks for the UCI burst issue and reports
// =============================================================================

module alm_uci_issue_sva
  import alm_pkg::*;
#(
    parameter int SEGMENT_BEATS = BURST_BEATS,
    parameter int OUTSTANDING   = 16
) (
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
    input logic                       aw_issue,
    input logic      [    SLOT_W-1:0] aw_slot,
    input logic                       withdraw,
    // stops
    input logic      [ JOB_SLOTS-1:0] slot_abort,
    input logic                       job_read,
    input logic      [    SLOT_W-1:0] job_slot,
    input logic                       b_valid,
    input logic                       b_ready,
    input logic      [           1:0] b_resp,
    // reports
    input logic                       done_valid,
    input logic                       done_ready,
    input uci_done_t                  done,
    input logic      [ JOB_SLOTS-1:0] slot_ready,
    input logic      [ JOB_SLOTS-1:0] slot_lap
);

  localparam int PageBytes = 4096;
  localparam int LineBytes = AXI_DATA_W / 8;
  localparam int LenDepth = 8;

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic done_fire;

  assign aw_fire   = aw_valid && aw_ready;
  assign w_fire    = w_valid && w_ready;
  assign b_fire    = b_valid && b_ready;
  assign done_fire = done_valid && done_ready;

  // ===========================================================================
  // Burst lengths in issue order, for the W beat count
  // ===========================================================================

  logic [AXI_LEN_W-1:0] issued_len [LenDepth];
  logic [          2:0] len_head;
  logic [          2:0] len_tail;
  logic [          3:0] len_count;
  logic [AXI_LEN_W-1:0] beat_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_head   <= '0;
      len_tail   <= '0;
      len_count  <= '0;
      beat_index <= '0;
    end else begin
      if (aw_issue) begin
        len_tail <= len_tail + 1'b1;
      end else if (withdraw) begin
        len_tail <= len_tail - 1'b1;
      end
      if (w_fire && w_last) begin
        len_head <= len_head + 1'b1;
      end
      len_count <= len_count + 4'(aw_issue) - 4'(withdraw) - 4'(w_fire && w_last);
      if (w_fire) begin
        beat_index <= w_last ? '0 : beat_index + 1'b1;
      end
    end
  end

  // The burst fields follow the issue by one cycle
  logic aw_issued;

  always_ff @(posedge clk) begin
    aw_issued <= rst_n && aw_issue;
    if (aw_issued) begin
      issued_len[len_tail-1'b1] <= aw_len;
    end
  end

  // ===========================================================================
  // Stopped jobs, from the checker's own record of slots and responses
  // ===========================================================================

  localparam int RespDepth = 1 << $clog2(OUTSTANDING + 1);
  localparam int RespW = $clog2(RespDepth);

  logic [   SLOT_W-1:0] request_slot;
  logic [   SLOT_W-1:0] granted_slot  [RespDepth];
  logic [      RespW:0] resp_head;
  logic [      RespW:0] resp_tail;
  logic [   SLOT_W-1:0] resp_slot;
  logic [JOB_SLOTS-1:0] error_seen;
  logic [JOB_SLOTS-1:0] stopped;
  logic [JOB_SLOTS-1:0] stopped_before;
  logic                 request_before;
  logic                 ready_before;
  logic [          4:0] granted_open;
  logic                 w_of_held;

  // Responses return in grant order
  assign resp_slot = granted_slot[resp_head[RespW-1:0]];

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      request_slot <= aw_slot;
    end
    if (aw_fire) begin
      granted_slot[resp_tail[RespW-1:0]] <= request_slot;
    end
  end

  // A slot's job is stopped by its abort mark, an earlier error response
  // since the slot's job was read, or an error response offered in this cycle
  always_comb begin
    stopped = slot_abort | error_seen;
    if (b_valid && (resp_head != resp_tail) && resp_error(b_resp)) begin
      stopped[resp_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_head      <= '0;
      resp_tail      <= '0;
      error_seen     <= '0;
      stopped_before <= '0;
      request_before <= 1'b0;
      ready_before   <= 1'b0;
      granted_open   <= '0;
    end else begin
      if (aw_fire) begin
        resp_tail <= resp_tail + 1'b1;
      end
      if (b_fire) begin
        resp_head <= resp_head + 1'b1;
      end
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (job_read && (job_slot == SLOT_W'(slot))) begin
          error_seen[slot] <= 1'b0;
        end else if (b_fire && resp_error(b_resp) && (resp_slot == SLOT_W'(slot))) begin
          error_seen[slot] <= 1'b1;
        end
      end
      stopped_before <= stopped;
      request_before <= aw_valid;
      ready_before   <= aw_ready;
      granted_open   <= granted_open + 5'(aw_fire) - 5'(w_fire && w_last);
    end
  end

  // With every granted burst's W done, a beat on W belongs to the waiting request
  assign w_of_held = (granted_open == '0);

  // ===========================================================================
  // Reports
  // ===========================================================================

  job_tag_t report_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_expected <= '0;
    end else if (done_fire) begin
      report_expected <= tag_next(report_expected);
    end
  end

  // verilog_format: off

  // ===========================================================================
  // AXI write channels
  // ===========================================================================

  a_aw_hold        : assert property (aw_valid && !aw_ready && !withdraw
                                      |=> aw_valid && $stable(aw_addr) && $stable(aw_len));
  a_w_hold         : assert property (w_valid && !w_ready && !(withdraw && w_of_held)
                                      |=> w_valid && $stable(w_data) && $stable(w_strb)
                                          && $stable(w_last));

  // ===========================================================================
  // Withdrawn requests
  // ===========================================================================

  a_withdraw_held    : assert property (withdraw |-> aw_valid && !aw_ready);
  a_withdraw_stopped : assert property (withdraw |-> stopped[request_slot]);
  a_withdraw_only    : assert property (request_before && !ready_before && !aw_valid
                                        |-> $past(withdraw));
  a_stopped_dropped  : assert property (aw_valid |-> !stopped_before[request_slot]);
  a_resp_expected    : assert property (b_fire |-> resp_head != resp_tail);
  a_burst_length   : assert property (aw_valid |-> aw_len < AXI_LEN_W'(BURST_BEATS)
                                                   && aw_len < AXI_LEN_W'(SEGMENT_BEATS));
  a_beat_aligned   : assert property (aw_valid |-> aw_addr[$clog2(LineBytes)-1:0] == '0);
  a_no_4k_crossing : assert property (aw_valid |-> 32'(aw_addr[11:0])
                                                   + (32'(aw_len) + 1) * LineBytes <= PageBytes);
  a_issue_order    : assert property (len_count <= 4'(LenDepth));
  a_w_issued       : assert property (w_valid |-> len_count != '0);
  a_w_beats        : assert property (w_fire |-> w_last == (beat_index == issued_len[len_head]));
  a_w_strobes      : assert property (w_valid && !w_last |-> &w_strb);
  a_w_not_empty    : assert property (w_valid |-> w_strb != '0);

  // ===========================================================================
  // Reports in job order
  // ===========================================================================

  a_done_hold      : assert property (done_valid && !done_ready
                                      |=> done_valid && $stable(done));
  a_done_order     : assert property (done_fire |-> done.job == report_expected);
  a_done_live      : assert property (done_valid |-> tag_live(done.job, slot_ready, slot_lap));

  // verilog_format: on

endmodule
