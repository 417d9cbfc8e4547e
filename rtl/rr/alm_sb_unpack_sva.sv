// =============================================================================
// alm_sb_unpack_sva.sv : read-back, count and rate checks for alm_sb_unpack
// =============================================================================

// The checker splits the beats it sees taken into lines again and reads each
// line back with the specification's rule. A beat's first line leaves two
// cycles after the beat is taken when nothing is ahead of it.
module alm_sb_unpack_sva
  import alm_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input sb_fmt_t                           fmt,
    input logic [SB_SHIFT_W-1:0]             shift,
    input logic [10:0]                       lines,
    input logic                              beat_valid,
    input logic                              beat_ready,
    input logic [AXI_DATA_W-1:0]             beat_data,
    input logic                              line_valid,
    input logic [GROUP_LANES-1:0][LLR_W-1:0] line,
    input logic                              line_last,
    input logic                              held_valid,
    input logic                              held_split
);

  localparam int BEAT_BITS   = AXI_DATA_W;
  localparam int STREAM_BITS = 4 * BEAT_BITS;

  default clocking cb @(posedge clk);
  endclocking
  `include "alm_checker_guard.svh"

  function automatic int stored_bits(sb_fmt_t format);
    return (format == SB_FMT_6) ? 6 : (format == SB_FMT_4) ? 4 : 8;
  endfunction

  // r = sign(q) * min(|q| << s, 127) for a b-bit field q
  function automatic logic [LLR_W-1:0] spec_read_back(int field, int bits, int shift_by);
    int code;
    int magnitude;
    if (bits == 8) begin
      return LLR_W'(field);
    end
    code      = (field >= (1 << (bits - 1))) ? field - (1 << bits) : field;
    magnitude = (code < 0) ? -code : code;
    magnitude = magnitude << shift_by;
    if (magnitude > 127) begin
      magnitude = 127;
    end
    return LLR_W'((code < 0) ? -magnitude : magnitude);
  endfunction

  // ===========================================================================
  // Counts of the CB
  // ===========================================================================

  logic                          beat_take;
  sb_fmt_t                       cb_fmt;
  logic [SB_SHIFT_W-1:0]         cb_shift;
  int                            cb_lines;
  int                            cb_beats;
  int                            lines_out;
  int                            beats_in;
  logic [STREAM_BITS-1:0]        stream;
  int                            stream_bits;
  logic [GROUP_LANES-1:0][LLR_W-1:0] expected_line;

  assign beat_take = beat_valid && beat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cb_lines    <= 0;
      cb_beats    <= 0;
      lines_out   <= 0;
      beats_in    <= 0;
      stream      <= '0;
      stream_bits <= 0;
    end else if (start) begin
      cb_fmt      <= fmt;
      cb_shift    <= shift;
      cb_lines    <= int'(lines);
      cb_beats    <= (stored_bits(fmt) * int'(lines) + 7) / 8;
      lines_out   <= 0;
      beats_in    <= 0;
      stream      <= '0;
      stream_bits <= 0;
    end else begin
      logic [STREAM_BITS-1:0] joined;
      int                     bits;
      joined = stream;
      bits   = stream_bits;
      if (line_valid) begin
        joined = joined >> (GROUP_LANES * stored_bits(cb_fmt));
        bits   = bits - GROUP_LANES * stored_bits(cb_fmt);
      end
      if (beat_take && bits + BEAT_BITS <= STREAM_BITS) begin
        joined = joined | (STREAM_BITS'(beat_data) << bits);
        bits   = bits + BEAT_BITS;
      end
      // Bytes past the CB's last line are dropped
      if (line_valid && line_last) begin
        joined = '0;
        bits   = 0;
      end
      stream      <= joined;
      stream_bits <= bits;
      lines_out   <= lines_out + int'(line_valid);
      beats_in    <= beats_in + int'(beat_take);
    end
  end

  always_comb begin
    logic [BEAT_BITS-1:0] head;
    logic [LLR_W-1:0]     field;
    int                   bits;
    bits = stored_bits(cb_fmt);
    head = stream[BEAT_BITS-1:0];
    for (int j = 0; j < GROUP_LANES; j++) begin
      field            = LLR_W'(head >> (j * bits));
      expected_line[j] = spec_read_back(int'(field) & ((1 << bits) - 1), bits, int'(cb_shift));
    end
  end

  // verilog_format: off

  // Caller's rules: a start only once the CB before has all its lines out
  a_start_idle    : assert property (start |-> lines_out == cb_lines);
  a_start_format  : assert property (start |-> fmt != SB_FMT_BAD && lines != '0);

  // Exactly ceil(4b * K / 32) beats, then ready stays low until the next start
  a_beat_count    : assert property (beat_take && !start |-> beats_in < cb_beats);
  a_ready_done    : assert property (beats_in == cb_beats && !start |-> !beat_ready);
  a_beats_first   : assert property (line_valid && line_last |-> beats_in == cb_beats);

  // Ready only with room: the held beat is free or split in this cycle
  a_ready_room    : assert property (beat_ready |-> !held_valid || held_split);
  a_stream_room   : assert property (beat_take |-> stream_bits + BEAT_BITS <= STREAM_BITS);

  // Exactly K lines in order, each the read-back of its codes, and line_last
  // only with line K - 1
  a_line_count    : assert property (line_valid |-> lines_out < cb_lines);
  a_line_last     : assert property (line_valid |-> line_last == (lines_out == cb_lines - 1));
  a_line_codes    : assert property (line_valid |-> stream_bits >= GROUP_LANES * stored_bits(cb_fmt));
  a_line_data     : assert property (line_valid |-> line == expected_line);

  // One line per cycle while beats are offered: a gap inside a CB follows a
  // cycle without a beat offered
  a_line_rate     : assert property (history_clean(2) && !line_valid && lines_out > 0
                                     && lines_out < cb_lines |-> $past(!beat_valid, 2));

  // verilog_format: on

endmodule
