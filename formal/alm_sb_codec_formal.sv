// =============================================================================
// alm_sb_codec_formal.sv : proof harness for soft-buffer pack and unpack
// =============================================================================

// The packer's beats reach the unpacker through a FIFO that stands for the
// write-back buffer and memory. CBs of any format, shift and line count up to
// MAX_LINES are packed one after another, and the packer starts the next CB
// in the cycle after a last line while the unpacker still works on the CB
// before. R stalls are free. Lines enter the packer one per cycle and each
// unit starts as soon as the harness allows, because free gaps there made
// the bounded check too slow to reach two CBs.
//
// One line, picked freely as it enters the packer, is followed to the
// unpacker's output, where it must leave in its CB and place with
// read-back(code(v)) in the checked lane. The lane is LANE, or with
// FORMAL_ANY_LANE any lane, picked freely and held.
module alm_sb_codec_formal
  import alm_pkg::*;
#(
    parameter int MAX_LINES = 5,
    parameter int LANE      = 10
) (
    input logic                  clk,
    input logic                  rst_n,
    input sb_fmt_t               new_fmt,
    input logic [SB_SHIFT_W-1:0] new_shift,
    input logic [           2:0] new_lines,
    input logic                  pack_go,
    input logic                  unpack_go,
    input logic                  line_offer,
    input logic [AXI_DATA_W-1:0] line_data,
    input logic                  pick,
    input logic                  r_offer,
    input logic [           4:0] any_lane
);

  localparam int LOOP_DEPTH = 2 * MAX_LINES;
  localparam int COUNT_W    = $clog2(LOOP_DEPTH + 1);

  // read-back(code(v)) by the specification, one lane
  function automatic logic [LLR_W-1:0] spec_value(logic [LLR_W-1:0] value, sb_fmt_t format,
                                                  logic [SB_SHIFT_W-1:0] shift_by);
    logic [8:0] magnitude;
    logic [8:0] half;
    logic [8:0] code;
    logic [9:0] back;
    if (format != SB_FMT_6 && format != SB_FMT_4) begin
      return value;
    end
    magnitude = value[LLR_W-1] ? 9'(-signed'({1'b1, value})) : 9'(value);
    half      = (shift_by == 0) ? 9'd0 : 9'(1) << (shift_by - 1);
    code      = (magnitude + half) >> shift_by;
    if (format == SB_FMT_4 && code > 9'd7) begin
      code = 9'd7;
    end
    if (format == SB_FMT_6 && code > 9'd31) begin
      code = 9'd31;
    end
    back = 10'(code) << shift_by;
    if (back > 10'd127) begin
      back = 10'd127;
    end
    return value[LLR_W-1] ? LLR_W'(-back) : LLR_W'(back);
  endfunction

  function automatic logic [3:0] beat_count(logic [2:0] count, sb_fmt_t format);
    unique case (format)
      SB_FMT_6: return 4'((6 * 4'(count) + 7) >> 3);
      SB_FMT_4: return 4'((4 * 4'(count) + 7) >> 3);
      default:  return 4'(count);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Units and the loop FIFO
  // ---------------------------------------------------------------------------

  logic                              pack_start;
  sb_fmt_t                           pack_fmt;
  logic [SB_SHIFT_W-1:0]             pack_shift;
  logic                              pack_line_valid;
  logic                              pack_line_last;
  logic                              pack_beat_valid;
  logic [AXI_DATA_W-1:0]             pack_beat_data;
  logic                              pack_beat_last;
  logic                              unpack_start;
  sb_fmt_t                           unpack_fmt;
  logic [SB_SHIFT_W-1:0]             unpack_shift;
  logic [2:0]                        unpack_lines;
  logic                              beat_valid;
  logic                              beat_ready;
  logic                              line_valid;
  logic [GROUP_LANES-1:0][LLR_W-1:0] line;
  logic                              line_last;
  logic                              loop_room;
  logic                              loop_valid;
  logic [AXI_DATA_W:0]               loop_data;
  logic [COUNT_W-1:0]                loop_count;
  logic                              queued;
  sb_fmt_t                           queued_fmt;
  logic [SB_SHIFT_W-1:0]             queued_shift;
  logic [2:0]                        queued_lines;

  alm_sb_pack u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (pack_start),
      .fmt       (pack_fmt),
      .shift     (pack_shift),
      .line_valid(pack_line_valid),
      .line_last (pack_line_last),
      .line      (line_data),
      .beat_valid(pack_beat_valid),
      .beat_data (pack_beat_data),
      .beat_last (pack_beat_last)
  );

  // Beats keep their last flag for the count check
  alm_fifo #(
      .WIDTH       (AXI_DATA_W + 1),
      .DEPTH       (LOOP_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_loop (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_beat_valid),
      .in_ready (loop_room),
      .in_data  ({pack_beat_last, pack_beat_data}),
      .out_valid(loop_valid),
      .out_ready(beat_ready && r_offer),
      .out_data (loop_data),
      .count    (loop_count)
  );

  assign beat_valid = loop_valid && r_offer;

  alm_sb_unpack u_unpack (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (unpack_start),
      .fmt       (queued_fmt),
      .shift     (queued_shift),
      .lines     (11'(queued_lines)),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat_data (loop_data[AXI_DATA_W-1:0]),
      .line_valid(line_valid),
      .line      (line),
      .line_last (line_last)
  );

  // ---------------------------------------------------------------------------
  // Packer side: one CB after another
  // ---------------------------------------------------------------------------

  // A CB's format, shift and line count wait in a one-entry queue for the
  // unpacker, so the packer runs at most one CB ahead
  logic                  pack_open;
  logic [           2:0] pack_lines;
  logic [           2:0] pack_sent;
  logic [           1:0] pack_cb;

  assign pack_start      = rst_n && !pack_open && !queued && pack_go;
  assign pack_fmt        = new_fmt;
  assign pack_shift      = new_shift;
  assign pack_line_valid = pack_open && line_offer;
  assign pack_line_last  = pack_sent == pack_lines - 1'b1;

  m_paced  : assume property (@(posedge clk) pack_go && unpack_go && line_offer);
  m_format : assume property (@(posedge clk) !pack_start || new_fmt != SB_FMT_BAD);
  m_lines  : assume property (@(posedge clk) !pack_start
                              || (new_lines != '0 && new_lines <= 3'(MAX_LINES)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_open <= 1'b0;
      pack_cb   <= '0;
      pack_sent <= '0;
    end else begin
      if (pack_start) begin
        pack_open  <= 1'b1;
        pack_lines <= new_lines;
        pack_sent  <= '0;
        pack_cb    <= pack_cb + 1'b1;
      end else if (pack_line_valid) begin
        pack_sent <= pack_sent + 1'b1;
        if (pack_line_last) begin
          pack_open <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unpacker side
  // ---------------------------------------------------------------------------

  logic       unpack_open;
  logic [2:0] first_lines;
  logic [2:0] unpack_seen;
  logic [3:0] unpack_beats;
  logic [1:0] unpack_cb;
  logic       beat_fire;

  assign unpack_start = rst_n && queued && !unpack_open && unpack_go;
  assign beat_fire    = beat_valid && beat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued      <= 1'b0;
      unpack_open <= 1'b0;
      unpack_cb   <= '0;
    end else begin
      if (pack_start) begin
        queued       <= 1'b1;
        queued_fmt   <= new_fmt;
        queued_shift <= new_shift;
        queued_lines <= new_lines;
      end else if (unpack_start) begin
        queued <= 1'b0;
      end
      if (unpack_start) begin
        unpack_open  <= 1'b1;
        unpack_cb    <= unpack_cb + 1'b1;
        unpack_fmt   <= queued_fmt;
        unpack_shift <= queued_shift;
        unpack_lines <= queued_lines;
        unpack_seen  <= '0;
        if (unpack_cb == '0) begin
          first_lines <= queued_lines;
        end
        unpack_beats <= '0;
      end else begin
        if (line_valid) begin
          unpack_seen <= unpack_seen + 1'b1;
          if (line_last) begin
            unpack_open <= 1'b0;
          end
        end
        if (beat_fire) begin
          unpack_beats <= unpack_beats + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // The picked line
  // ---------------------------------------------------------------------------

  logic [           4:0] lane;

`ifdef FORMAL_ANY_LANE
  logic [4:0] lane_held;

  always_ff @(posedge clk) lane_held <= any_lane;

  m_lane : assume property (@(posedge clk) first || any_lane == lane_held);

  assign lane = any_lane;
`else
  logic unused_lane;

  assign unused_lane = ^any_lane;
  assign lane        = 5'(LANE);
`endif

  sb_fmt_t               cb_fmt;
  logic [SB_SHIFT_W-1:0] cb_shift;
  logic                  picked;
  logic [           1:0] picked_cb;
  logic [           2:0] picked_index;
  logic [     LLR_W-1:0] picked_value;

  always_ff @(posedge clk) begin
    if (pack_start) begin
      cb_fmt   <= new_fmt;
      cb_shift <= new_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      picked <= 1'b0;
    end else begin
      if (pack_line_valid && pick && !picked) begin
        picked       <= 1'b1;
        picked_cb    <= pack_cb;
        picked_index <= pack_sent;
        picked_value <= spec_value(line_data[LLR_W*lane+:LLR_W], cb_fmt, cb_shift);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic at_picked;

  assign at_picked = line_valid && picked && unpack_cb == picked_cb && unpack_seen == picked_index;

  // The picked line leaves at its place with the read-back of its code
  a_picked_value : assert property (@(posedge clk) !rst_n || !at_picked || line[lane] == picked_value);

  // Lines only inside an unpacker CB, exactly its count, and line_last with the last
  a_line_open    : assert property (@(posedge clk) !rst_n || !line_valid || unpack_open);
  a_line_last    : assert property (@(posedge clk) !rst_n || !line_valid
                                    || line_last == (unpack_seen == unpack_lines - 1'b1));

  // Beats per CB by the formula, beat_last on the CB's last beat, and the
  // unpacker takes none past that count
  a_beat_count   : assert property (@(posedge clk) !rst_n || !beat_fire
                                    || unpack_beats < beat_count(unpack_lines, unpack_fmt));
  a_beat_last    : assert property (@(posedge clk) !rst_n || !beat_fire
                                    || loop_data[AXI_DATA_W]
                                       == (unpack_beats == beat_count(unpack_lines, unpack_fmt) - 1'b1));
  a_all_beats    : assert property (@(posedge clk) !rst_n || !(line_valid && line_last)
                                    || unpack_beats == beat_count(unpack_lines, unpack_fmt));

  // The loop never overflows, as it holds two CBs of beats at most
  a_loop_room    : assert property (@(posedge clk) !rst_n || !pack_beat_valid || loop_room);

  // Two CBs of different line counts, each format, and a picked line in
  // the second CB
  c_two_counts   : cover property (@(posedge clk) rst_n && line_valid && line_last
                                   && unpack_cb == 2'd2 && unpack_lines != first_lines);
  c_second_pick  : cover property (@(posedge clk) rst_n && at_picked && picked_cb == 2'd2);
  c_six_bits     : cover property (@(posedge clk) rst_n && line_valid && line_last
                                   && unpack_fmt == SB_FMT_6 && unpack_lines == 3'd5);
  c_four_bits    : cover property (@(posedge clk) rst_n && line_valid && line_last
                                   && unpack_fmt == SB_FMT_4 && unpack_lines == 3'd3);
  c_eight_bits   : cover property (@(posedge clk) rst_n && line_valid && line_last
                                   && unpack_fmt == SB_FMT_8);
  c_early_start  : cover property (@(posedge clk) rst_n && pack_start && unpack_open
                                   && loop_count != '0);

endmodule
