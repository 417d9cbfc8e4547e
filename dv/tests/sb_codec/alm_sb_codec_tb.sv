// =============================================================================
// alm_sb_codec_tb.sv : soft-buffer packer and unpacker test wrapper
// =============================================================================

// With loop low, both units are driven from their own ports. With loop high,
// the packer's beats reach the unpacker through a FIFO that stands for the
// write-back buffer and memory, and the unpack_beat_* inputs are ignored.
module alm_sb_codec_tb
  import alm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  loop,

    // Packer
    input  logic                  pack_start,
    input  logic [           1:0] pack_fmt,
    input  logic [           1:0] pack_shift,
    input  logic                  pack_line_valid,
    input  logic                  pack_line_last,
    input  logic [AXI_DATA_W-1:0] pack_line,
    output logic                  pack_beat_valid,
    output logic [AXI_DATA_W-1:0] pack_beat_data,
    output logic                  pack_beat_last,

    // Unpacker
    input  logic                  unpack_start,
    input  logic [           1:0] unpack_fmt,
    input  logic [           1:0] unpack_shift,
    input  logic [          10:0] unpack_lines,
    input  logic                  unpack_beat_valid,
    output logic                  unpack_beat_ready,
    input  logic [AXI_DATA_W-1:0] unpack_beat_data,
    output logic                  unpack_line_valid,
    output logic [AXI_DATA_W-1:0] unpack_line,
    output logic                  unpack_line_last,

    // Unpacker's beat port, whichever side feeds it
    output logic                  beat_in_valid,
    output logic                  beat_in_ready,
    output logic                  loop_room
);

  localparam int LOOP_DEPTH = 8;

  logic [GROUP_LANES-1:0][LLR_W-1:0] pack_lanes;
  logic [GROUP_LANES-1:0][LLR_W-1:0] unpack_lanes;
  logic                              loop_valid;
  logic [        AXI_DATA_W-1:0]     loop_data;
  logic [        AXI_DATA_W-1:0]     beat_in_data;
  logic [ $clog2(LOOP_DEPTH+1)-1:0]  loop_count;

  assign pack_lanes  = pack_line;
  assign unpack_line = unpack_lanes;

  alm_sb_pack u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (pack_start),
      .fmt       (sb_fmt_t'(pack_fmt)),
      .shift     (pack_shift),
      .line_valid(pack_line_valid),
      .line_last (pack_line_last),
      .line      (pack_lanes),
      .beat_valid(pack_beat_valid),
      .beat_data (pack_beat_data),
      .beat_last (pack_beat_last)
  );

  alm_fifo #(
      .WIDTH       (AXI_DATA_W),
      .DEPTH       (LOOP_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_loop (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (loop && pack_beat_valid),
      .in_ready (loop_room),
      .in_data  (pack_beat_data),
      .out_valid(loop_valid),
      .out_ready(loop && unpack_beat_ready),
      .out_data (loop_data),
      .count    (loop_count)
  );

  assign beat_in_valid = loop ? loop_valid : unpack_beat_valid;
  assign beat_in_data  = loop ? loop_data : unpack_beat_data;
  assign beat_in_ready = unpack_beat_ready;

  alm_sb_unpack u_unpack (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (unpack_start),
      .fmt       (sb_fmt_t'(unpack_fmt)),
      .shift     (unpack_shift),
      .lines     (unpack_lines),
      .beat_valid(beat_in_valid),
      .beat_ready(unpack_beat_ready),
      .beat_data (beat_in_data),
      .line_valid(unpack_line_valid),
      .line      (unpack_lanes),
      .line_last (unpack_line_last)
  );

endmodule
