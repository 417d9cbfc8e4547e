// =============================================================================
// alm_sb_pack_sva.sv : packing, count and latency checks for alm_sb_pack
// =============================================================================

// The checker packs every line again with the code rule and the line layout.
// The packer's latency is fixed: a beat leaves two cycles after the line that
// completes it, and a partial last beat behind a full one a cycle later.
module alm_sb_pack_sva
  import alm_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input sb_fmt_t                           fmt,
    input logic [SB_SHIFT_W-1:0]             shift,
    input logic                              line_valid,
    input logic                              line_last,
    input logic [GROUP_LANES-1:0][LLR_W-1:0] line,
    input logic                              beat_valid,
    input logic [AXI_DATA_W-1:0]             beat_data,
    input logic                              beat_last
);

  localparam int BEAT_BITS    = AXI_DATA_W;

  default clocking cb @(posedge clk);
  endclocking
  `include "alm_checker_guard.svh"

  function automatic int stored_bits(sb_fmt_t format);
    return (format == SB_FMT_6) ? 6 : (format == SB_FMT_4) ? 4 : 8;
  endfunction

  // q = sign(v) * min((|v| + h) >> s, 2^(b-1) - 1), as a b-bit field
  function automatic logic [7:0] spec_code(logic [7:0] value, int bits, int shift_by);
    int magnitude;
    int half;
    int code;
    if (bits == 8) begin
      return value;
    end
    half      = (shift_by == 0) ? 0 : (1 << (shift_by - 1));
    magnitude = value[7] ? -int'($signed(value)) : int'(value);
    code      = (magnitude + half) >> shift_by;
    if (code > (1 << (bits - 1)) - 1) begin
      code = (1 << (bits - 1)) - 1;
    end
    code = value[7] ? -code : code;
    return 8'(code) & 8'((1 << bits) - 1);
  endfunction

  typedef struct packed {
    logic                  valid;
    logic                  last;
    logic [BEAT_BITS-1:0]  data;
  } beat_t;

  // ===========================================================================
  // Caller's rules
  // ===========================================================================

  logic cb_armed;
  logic cb_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cb_armed <= 1'b0;
      cb_open  <= 1'b0;
    end else begin
      if (start) begin
        cb_armed <= 1'b1;
      end
      if (line_valid) begin
        cb_open <= !line_last;
        if (line_last) begin
          cb_armed <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Shadow packing
  // ===========================================================================

  // A line taken at one edge puts its beats in the first stage, and they are
  // expected two edges later. A partial beat behind a full one waits a third.
  sb_fmt_t                 cb_fmt;
  logic [SB_SHIFT_W-1:0]   cb_shift;
  sb_fmt_t                 line_fmt;
  logic [SB_SHIFT_W-1:0]   line_shift;
  logic [2*BEAT_BITS-1:0]  stream;
  int                      stream_bits;
  int                      cb_lines;
  int                      cb_beats;
  int                      expected_beats;
  beat_t                   full_1;
  beat_t                   full_2;
  beat_t                   partial_1;
  beat_t                   partial_2;
  beat_t                   late_1;
  beat_t                   late_2;
  beat_t                   late_3;
  beat_t                   expected;

  assign line_fmt   = start ? fmt : cb_fmt;
  assign line_shift = start ? shift : cb_shift;

  always_ff @(posedge clk) begin
    if (start) begin
      cb_fmt   <= fmt;
      cb_shift <= shift;
    end
  end

  always_ff @(posedge clk) begin
    logic [2*BEAT_BITS-1:0] joined;
    int                     bits;
    int                     lines_now;
    int                     beats_now;
    beat_t                  full_beat;
    beat_t                  partial_beat;
    if (!rst_n) begin
      stream      <= '0;
      stream_bits <= 0;
      cb_lines    <= 0;
      cb_beats    <= 0;
      full_1      <= '0;
      full_2      <= '0;
      partial_1   <= '0;
      partial_2   <= '0;
      late_1      <= '0;
      late_2      <= '0;
      late_3      <= '0;
    end else begin
      full_beat    = '0;
      partial_beat = '0;
      joined       = start ? '0 : stream;
      bits         = start ? 0 : stream_bits;
      lines_now    = start ? 0 : cb_lines;
      beats_now    = start ? 0 : cb_beats;
      if (line_valid) begin
        for (int j = 0; j < GROUP_LANES; j++) begin
          joined |= (2 * BEAT_BITS)'(spec_code(line[j], stored_bits(line_fmt), int'(line_shift)))
                    << (bits + j * stored_bits(line_fmt));
        end
        bits      += GROUP_LANES * stored_bits(line_fmt);
        lines_now += 1;
        if (bits >= BEAT_BITS) begin
          full_beat.valid = 1'b1;
          full_beat.last  = line_last && (bits == BEAT_BITS);
          full_beat.data  = joined[BEAT_BITS-1:0];
          joined          = joined >> BEAT_BITS;
          bits           -= BEAT_BITS;
          beats_now      += 1;
        end
        if (line_last && bits > 0) begin
          partial_beat.valid = 1'b1;
          partial_beat.last  = 1'b1;
          partial_beat.data  = joined[BEAT_BITS-1:0];
          beats_now         += 1;
        end
        if (line_last) begin
          joined = '0;
          bits   = 0;
        end
      end
      stream         <= joined;
      stream_bits    <= bits;
      cb_lines       <= lines_now;
      cb_beats       <= beats_now;
      expected_beats <= (stored_bits(line_fmt) * lines_now + 7) / 8;

      full_1    <= full_beat;
      partial_1 <= full_beat.valid ? '0 : partial_beat;
      late_1    <= full_beat.valid ? partial_beat : '0;
      full_2    <= full_1;
      partial_2 <= partial_1;
      late_2    <= late_1;
      late_3    <= late_2;
    end
  end

  always_comb begin
    expected = '0;
    if (full_2.valid) begin
      expected = full_2;
    end else if (partial_2.valid) begin
      expected = partial_2;
    end else if (late_3.valid) begin
      expected = late_3;
    end
  end

  // ===========================================================================
  // Beats per CB at the output
  // ===========================================================================

  // The formula's count of each closed CB waits in a queue until that CB's
  // last beat leaves. A start that ends a stopped CB lets the stopped CB's
  // beats in flight mix with the next CB's, so the count after it is not
  // judged.
  int unsigned beats_due[$];
  int unsigned beats_seen;
  logic        closed;
  logic        mixed;
  logic        count_wrong;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= 1'b0;
    end else begin
      closed <= line_valid && line_last;
    end
  end

  always_ff @(posedge clk) begin
    count_wrong <= 1'b0;
    if (!rst_n) begin
      beats_due.delete();
      beats_seen <= 0;
      mixed      <= 1'b0;
    end else begin
      if (closed) begin
        beats_due.push_back(expected_beats);
      end
      if (start && cb_open) begin
        mixed <= 1'b1;
      end
      if (beat_valid && beat_last) begin
        count_wrong <= !mixed && (beats_due.size() != 0) && (beats_seen + 1 != beats_due[0]);
        if (beats_due.size() != 0) begin
          void'(beats_due.pop_front());
        end
        beats_seen <= 0;
        mixed      <= start && cb_open;
      end else if (beat_valid) begin
        beats_seen <= beats_seen + 1;
      end
    end
  end

  // verilog_format: off

  // Caller's rules: lines only after a start, and a free cycle after every
  // CB's last line. A start may also end a CB whose write-back was stopped
  // after an error response. Its carry is then dropped, and the shadow
  // packing above restarts with it.
  c_start_stopped : cover property (start && cb_open);
  a_start_format  : assert property (start |-> fmt != SB_FMT_BAD);
  a_line_started  : assert property (line_valid |-> start || cb_armed);
  a_gap_after_last: assert property (line_valid && line_last |=> !line_valid);

  // Beats exactly when due, one per cycle, with the packed codes and zero
  // bytes past the last line, and beat_last only on a CB's last beat
  a_beat_due      : assert property (beat_valid == expected.valid);
  a_one_beat      : assert property (!((full_2.valid || partial_2.valid) && late_3.valid));
  a_beat_data     : assert property (beat_valid |-> beat_data == expected.data);
  a_beat_last     : assert property (beat_valid |-> beat_last == expected.last);

  // Beats per CB by the formula ceil(4b * K / 32), counted at the output
  a_beats_per_cb  : assert property (!count_wrong);
  a_beat_counted  : assert property (beat_valid && beat_last |-> beats_due.size() != 0 || closed);

  // verilog_format: on

endmodule
