// =============================================================================
// alm_harq_prefetch_sva.sv : AXI read and fill checks for HARQ prefetch
// =============================================================================

module alm_harq_prefetch_sva
  import alm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ar_valid,
    input logic                       ar_ready,
    input logic      [AXI_ADDR_W-1:0] ar_addr,
    input logic      [ AXI_LEN_W-1:0] ar_len,
    input logic                       r_valid,
    input logic                       r_ready,
    input logic                       fill_req,
    input job_tag_t                   fill_job,
    input logic                       fill_ack,
    input logic                       flag_push,
    input logic                       flag_ready,
    input logic                       start,
    input logic      [          10:0] lines,
    input sb_fmt_t                    fmt,
    input logic                       reading,
    input logic                       line_valid,
    input logic                       line_last,
    input logic                       line_write
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;

  default clocking cb @(posedge clk);
  endclocking
  `include "alm_checker_guard.svh"

  int     reads_out;
  longint cb_beats;
  longint cb_lines;
  longint ar_beats;
  longint r_beats;
  longint lines_out;
  longint ar_base;
  logic   ar_first;

  function automatic int stored_line_bytes(sb_fmt_t value);
    return (value == SB_FMT_6) ? 24 : (value == SB_FMT_4) ? 16 : 32;
  endfunction

  // Beats and lines of the CB being read, from its line count and format
  always_ff @(posedge clk) begin
    if (start) begin
      cb_lines  <= longint'(lines);
      cb_beats  <= (longint'(lines) * stored_line_bytes(fmt) + BEAT_BYTES - 1) / BEAT_BYTES;
      ar_beats  <= 0;
      r_beats   <= 0;
      lines_out <= 0;
      ar_first  <= 1'b1;
    end else begin
      if (ar_valid && ar_ready) begin
        ar_beats <= ar_beats + longint'(ar_len) + 1;
        ar_first <= 1'b0;
        if (ar_first) begin
          ar_base <= longint'(ar_addr);
        end
      end
      if (r_valid && r_ready) begin
        r_beats <= r_beats + 1;
      end
      if (line_valid) begin
        lines_out <= lines_out + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_out <= 0;
    end else begin
      reads_out <= reads_out + int'(ar_valid && ar_ready);
    end
  end

  // verilog_format: off

  // Address channel holds until taken, and bursts stay inside 4 KB
  a_ar_hold    : assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_addr)
                                                           && $stable(ar_len));
  a_ar_4k      : assert property (ar_valid |-> int'(ar_addr % PAGE_BYTES)
                                               + (int'(ar_len) + 1) * BEAT_BYTES <= PAGE_BYTES);
  a_ar_len     : assert property (ar_valid |-> ar_len < AXI_LEN_W'(BURST_BEATS));
  a_ar_aligned : assert property (ar_valid |-> ar_addr[4:0] == '0);
  a_r_expected : assert property (r_valid && r_ready |-> reads_out > 0);

  // A CB reads exactly its beats, in whole bursts from its base, and fills
  // exactly its lines
  a_ar_beats   : assert property (ar_valid |-> ar_beats + longint'(ar_len) + 1 <= cb_beats);
  a_ar_full    : assert property (ar_valid && ar_beats + longint'(ar_len) + 1 < cb_beats
                                  |-> ar_len == AXI_LEN_W'(BURST_BEATS - 1));
  a_ar_addr    : assert property (ar_valid && !ar_first
                                  |-> longint'(ar_addr) == ar_base + ar_beats * BEAT_BYTES);
  a_r_beats    : assert property (r_valid && r_ready |-> r_beats < ar_beats);
  a_line_count : assert property (line_valid |-> lines_out < cb_lines);
  a_line_last  : assert property (line_valid |-> line_last == (lines_out + 1 == cb_lines));
  a_read_end   : assert property (reading ##1 !reading |-> ar_beats == cb_beats
                                                         && r_beats == cb_beats
                                                         && lines_out == cb_lines);
  a_r_ready    : assert property (r_ready |-> reading);

  // R is held back only while the unpacker still has a whole line to give,
  // so a held beat is followed by a line
  a_r_held     : assert property (reading && r_valid && !r_ready && r_beats < cb_beats
                                  |=> line_valid);
  a_line_read  : assert property (line_valid |-> reading);
  a_line_write : assert property (line_write |-> line_valid);

  // Context table handshake
  a_fill_hold  : assert property (fill_req && !fill_ack |=> fill_req && $stable(fill_job));

  // The flag queue never overflows
  a_flag_room  : assert property (flag_push |-> flag_ready);

  // verilog_format: on

endmodule
