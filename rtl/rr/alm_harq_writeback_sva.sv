// =============================================================================
// alm_harq_writeback_sva.sv : AXI write and queue checks for HARQ write-back
// =============================================================================

module alm_harq_writeback_sva
  import alm_pkg::*;
#(
    parameter int SEQ_W = 6
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       aw_valid,
    input logic                       aw_ready,
    input logic      [AXI_ADDR_W-1:0] aw_addr,
    input logic      [ AXI_LEN_W-1:0] aw_len,
    input logic                       w_valid,
    input logic                       w_ready,
    input logic                       w_last,
    input logic      [AXI_STRB_W-1:0] w_strb,
    input logic                       b_valid,
    input logic                       b_ready,
    input logic      [           1:0] b_resp,
    input logic                       aw_idle,
    input logic      [     SEQ_W-1:0] burst_seq,
    input logic      [     SEQ_W-1:0] resp_seq,
    input logic                       wb_valid,
    input job_tag_t                   wb_job,
    input logic                       enter,
    input logic                       token_ready,
    input logic                       data_push,
    input logic                       data_ready,
    input logic                       data_valid,
    input logic                       head_push,
    input logic                       head_ready,
    input logic                       flag_push,
    input logic                       flag_ready,
    input logic                       resp_push,
    input logic                       resp_ready,
    input logic                       token_skip,
    input logic                       reading,
    input logic                       setup,
    input logic      [     COL_W-1:0] high_column,
    input logic      [   GROUP_W:0]   groups,
    input sb_fmt_t                    fmt,
    input logic                       stop,
    input logic                       burst_push,
    input logic                       burst_push_marker,
    input logic      [AXI_ADDR_W-1:0] burst_push_addr,
    input logic      [ AXI_LEN_W-1:0] burst_push_len,
    input logic                       burst_pop,
    input logic                       burst_pop_marker,
    input logic                       burst_pop_killed,
    input logic      [AXI_ADDR_W-1:0] burst_pop_addr,
    input logic                       data_last,
    input logic                       data_pop
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;
  localparam int BURST_BYTES = BURST_BEATS * BEAT_BYTES;
  localparam int ENDS = 8;
  localparam int WRITES = 16;

  function automatic int stored_line_bytes(sb_fmt_t value);
    return (value == SB_FMT_6) ? 24 : (value == SB_FMT_4) ? 16 : 32;
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  `include "alm_checker_guard.svh"

  logic                  aw_valid_q;
  logic                  aw_rise;
  logic                  b_error;
  logic                  dropped;
  logic                  pending;
  logic [AXI_ADDR_W-1:0] pending_addr;
  logic [ AXI_LEN_W-1:0] pending_len;
  logic [     SEQ_W-1:0] aw_seq;
  logic                  stopped;
  logic [     SEQ_W-1:0] stop_seq;
  logic [   AXI_LEN_W:0] w_count;
  logic [   AXI_LEN_W:0] w_expected;
  logic                  w_open;
  int                    writes_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_count    <= '0;
      w_open     <= 1'b0;
      writes_out <= 0;
    end else begin
      if (aw_valid && aw_ready) begin
        w_expected <= (AXI_LEN_W + 1)'(aw_len) + 1'b1;
        w_open     <= 1'b1;
      end
      if (w_valid && w_ready) begin
        w_count <= w_last ? '0 : w_count + 1'b1;
        if (w_last) begin
          w_open <= 1'b0;
        end
      end
      writes_out <= writes_out + int'(aw_valid && aw_ready) - int'(b_valid && b_ready);
    end
  end

  // CB of the raised AW, and the CB stopped by an error response
  assign b_error = b_valid && resp_error(b_resp);
  assign aw_rise = aw_valid && !aw_valid_q;
  assign dropped = burst_pop && !burst_pop_marker && burst_pop_killed;

  always_ff @(posedge clk) begin
    if (aw_idle) begin
      aw_seq <= burst_seq;
    end
    if (aw_valid) begin
      pending_addr <= aw_addr;
      pending_len  <= aw_len;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      pending    <= 1'b0;
      stopped    <= 1'b0;
    end else begin
      aw_valid_q <= aw_valid;
      pending    <= (pending || aw_valid) && !(aw_valid && aw_ready) && !dropped;
      if (b_error && b_ready) begin
        stopped  <= 1'b1;
        stop_seq <= resp_seq;
      end else if (aw_rise && aw_seq != stop_seq) begin
        stopped <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // CB extent, from the slot fields alone
  // ===========================================================================

  // cb_bytes is 4b times the CB's lines. Every burst pushed for the CB is
  // recorded with the CB's end address, in push order, and the AW side takes
  // the end of the burst it pops, for the strobe checks.
  longint                cb_bytes;
  longint                cb_beats;
  longint                cb_base;
  longint                cb_end;
  longint                pushed_beats;
  int                    pushed_bursts;
  longint                packed_beats;
  longint                end_of_push [ENDS];
  int                    cb_of_push  [ENDS];
  int                    cb_number;
  int                    push_index;
  int                    pop_index;
  longint                w_end;
  longint                w_address;
  int                    buffered;
  logic [AXI_STRB_W-1:0] strb_want;

  always_ff @(posedge clk) begin
    longint bytes;
    bytes = longint'(high_column - 1) * longint'(groups) * longint'(stored_line_bytes(fmt));
    if (setup) begin
      cb_bytes      <= bytes;
      cb_beats      <= (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
      pushed_beats  <= 0;
      pushed_bursts <= 0;
      packed_beats  <= 0;
    end else begin
      if (burst_push && !burst_push_marker) begin
        if (pushed_bursts == 0) begin
          cb_base <= longint'(burst_push_addr);
          cb_end  <= longint'(burst_push_addr) + cb_bytes;
        end
        pushed_beats  <= pushed_beats + longint'(burst_push_len) + 1;
        pushed_bursts <= pushed_bursts + 1;
      end
      if (data_push) begin
        packed_beats <= packed_beats + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_index <= 0;
      pop_index  <= 0;
      buffered   <= 0;
      cb_number  <= 0;
    end else begin
      if (setup) begin
        cb_number <= cb_number + 1;
      end
      if (burst_push && !burst_push_marker) begin
        end_of_push[push_index % ENDS] <= (pushed_bursts == 0)
                                          ? longint'(burst_push_addr) + cb_bytes : cb_end;
        cb_of_push[push_index % ENDS]  <= cb_number;
        push_index <= push_index + 1;
      end
      if (burst_pop && !burst_pop_marker) begin
        pop_index <= pop_index + 1;
        if (!burst_pop_killed) begin
          w_end     <= end_of_push[pop_index % ENDS];
          w_address <= longint'(burst_pop_addr);
        end
      end
      if (w_valid && w_ready) begin
        w_address <= w_address + BEAT_BYTES;
      end
      buffered <= buffered + int'(data_push) - int'(data_pop);
    end
  end

  // ===========================================================================
  // CB of each granted burst and of the response shown at B
  // ===========================================================================

  // Every CB set-up is numbered here, and each granted burst's number is kept
  // in grant order, so the head belongs to the response shown at B. A CB is
  // stopped from the first cycle one of its error responses is shown.
  int   granted_cb [WRITES];
  int   granted_in;
  int   granted_out;
  int   grant_cb;
  int   shown_cb;
  logic stop_known;
  int   stop_cb;

  assign grant_cb = cb_of_push[pop_index % ENDS];
  assign shown_cb = granted_cb[granted_out % WRITES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_in  <= 0;
      granted_out <= 0;
      stop_known  <= 1'b0;
    end else begin
      if (aw_valid && aw_ready) begin
        granted_cb[granted_in % WRITES] <= grant_cb;
        granted_in <= granted_in + 1;
      end
      if (b_valid && b_ready) begin
        granted_out <= granted_out + 1;
      end
      if (b_error && granted_out != granted_in) begin
        stop_known <= 1'b1;
        stop_cb    <= shown_cb;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < AXI_STRB_W; i++) begin
      strb_want[i] = (w_address + i < w_end);
    end
  end

  // verilog_format: off

  // Address and length hold while requested, and bursts stay inside 4 KB
  a_aw_hold      : assert property (aw_valid && !aw_ready |=> !aw_valid || ($stable(aw_addr)
                                                                          && $stable(aw_len)));
  a_aw_4k        : assert property (aw_valid |-> int'(aw_addr % PAGE_BYTES)
                                                 + (int'(aw_len) + 1) * BEAT_BYTES <= PAGE_BYTES);
  a_aw_len       : assert property (aw_valid |-> aw_len < AXI_LEN_W'(BURST_BEATS));
  a_aw_aligned   : assert property (aw_valid |-> aw_addr[4:0] == '0);

  // Write data follows its address at once and without gaps, with WLAST on the
  // last beat
  a_w_hold       : assert property (w_valid && !w_ready |=> w_valid);
  a_w_after_aw   : assert property (aw_valid && aw_ready |=> w_valid);
  a_w_in_burst   : assert property (w_valid |-> w_open || (aw_valid && aw_ready));
  a_w_last       : assert property (w_valid && w_ready |-> w_last == (w_count + 1'b1 == w_expected));
  a_w_gapless    : assert property (w_valid && w_ready && !w_last |=> w_valid);
  a_w_data       : assert property (w_valid |-> data_valid);
  a_b_expected   : assert property (b_valid && b_ready |-> writes_out > 0);
  a_writes_cap   : assert property (writes_out <= 16);

  // Beats and bursts of a CB follow from its lines and format alone
  a_cb_beats     : assert property (reading && !stop ##1 !reading |-> pushed_beats == cb_beats)
    else $error("CB burst beats %0d, expected %0d", pushed_beats, cb_beats);
  a_burst_addr   : assert property (burst_push && !burst_push_marker && pushed_bursts != 0
                                    |-> longint'(burst_push_addr)
                                        == cb_base + longint'(pushed_bursts) * BURST_BYTES);
  a_burst_fill   : assert property (burst_push && !burst_push_marker
                                    && pushed_beats + longint'(burst_push_len) + 1 < cb_beats
                                    |-> burst_push_len == AXI_LEN_W'(BURST_BEATS - 1));
  a_data_beats   : assert property (data_push |-> packed_beats < cb_beats);
  a_data_last    : assert property (data_push |-> data_last == (packed_beats + 1 == cb_beats));

  // Strobes are full except on a CB's partial last beat, and no byte past the
  // CB's last line is written
  a_strb_exact   : assert property (w_valid && w_ready |-> w_strb == strb_want);
  a_strb_inside  : assert property (w_valid && w_ready |-> w_address < w_end);
  a_strb_last    : assert property (w_valid && w_strb != '1 |-> w_last);

  // AW rises only with the whole burst in the data buffer
  a_aw_buffered  : assert property (aw_valid |-> buffered > int'(aw_len));

  // No burst of a CB is granted from the first cycle one of its error
  // responses is shown at B, and a stopped CB raises no AW after the response
  a_aw_error_grant : assert property (aw_valid && aw_ready
                                      |-> !(b_error && granted_out != granted_in
                                            && grant_cb == shown_cb)
                                          && !(stop_known && grant_cb == stop_cb))
    else $error("burst of CB %0d granted after its error response was shown", grant_cb);
  a_aw_error_stop : assert property (aw_rise |-> !(stopped && aw_seq == stop_seq));
  a_aw_stop_grant : assert property (aw_valid && aw_ready |-> !(stopped && aw_seq == stop_seq));

  // An ungranted request is lowered only while an error response is shown, and
  // comes back with its address unless withdrawn. Only a stopped CB leaves for
  // the drop path without a grant.
  a_aw_pause      : assert property (pending && !aw_valid |-> b_error);
  a_aw_resume     : assert property (pending && aw_valid |-> aw_addr == pending_addr
                                                           && aw_len == pending_len);
  a_aw_withdraw   : assert property (dropped |-> (stopped && burst_seq == stop_seq)
                                              || (b_error && b_ready && resp_seq == burst_seq));

  // Context table handshake
  a_wb_pulse     : assert property (wb_valid |=> !wb_valid || wb_job != $past(wb_job));

  // Token, data and flag queues never overflow
  a_enter_room   : assert property (enter |-> token_ready);
  a_data_room    : assert property (data_push |-> data_ready);
  a_head_room    : assert property (head_push |-> head_ready);
  a_flag_room    : assert property (flag_push |-> flag_ready);
  a_resp_room    : assert property (resp_push |-> resp_ready);
  a_skip_no_read : assert property (reading |-> !token_skip);

  // verilog_format: on

endmodule
