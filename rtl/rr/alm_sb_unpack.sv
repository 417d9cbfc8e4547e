// =============================================================================
// alm_sb_unpack.sv : soft-buffer beat unpacking and read-back
// =============================================================================

module alm_sb_unpack
  import alm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  sb_fmt_t                           fmt,
    input  logic [SB_SHIFT_W-1:0]             shift,
    input  logic [10:0]                       lines,
    input  logic                              beat_valid,
    output logic                              beat_ready,
    input  logic [AXI_DATA_W-1:0]             beat_data,
    output logic                              line_valid,
    output logic [GROUP_LANES-1:0][LLR_W-1:0] line,
    output logic                              line_last
);

  localparam int LINES_W   = 11;
  localparam int WORD_BITS = 64;
  localparam int REST_W    = AXI_DATA_W - WORD_BITS;
  localparam int JOIN_W    = AXI_DATA_W + REST_W;

  // Read-back of one code: sign(q) * min(|q| << s, 127)
  function automatic logic [LLR_W-1:0] read_back(logic [5:0] code, sb_fmt_t format,
                                                 logic [SB_SHIFT_W-1:0] shift_by);
    logic signed [9:0] value;
    logic signed [9:0] scaled;
    value  = (format == SB_FMT_4) ? signed'({{6{code[3]}}, code[3:0]})
                                  : signed'({{4{code[5]}}, code});
    scaled = value <<< shift_by;
    if (scaled > 10'sd127) begin
      scaled = 10'sd127;
    end else if (scaled < -10'sd127) begin
      scaled = -10'sd127;
    end
    return scaled[LLR_W-1:0];
  endfunction

  // ===========================================================================
  // CB state
  // ===========================================================================

  sb_fmt_t               cb_fmt;
  logic [SB_SHIFT_W-1:0] cb_shift;
  logic [   LINES_W-1:0] lines_left;
  logic [   LINES_W-1:0] beats_left;
  logic [           2:0] words;

  // Beat register, and the codes of a beat already split, low-aligned in
  // whole 64-bit words. The rest never holds more than one line.
  logic                  held_valid;
  logic [AXI_DATA_W-1:0] held;
  logic [    REST_W-1:0] rest;
  logic [           1:0] rest_words;

  logic                  beat_take;
  logic                  from_rest;
  logic                  emit;
  logic                  consume;
  logic [    JOIN_W-1:0] joined;
  logic [AXI_DATA_W-1:0] codes;
  logic [    REST_W-1:0] rest_split;
  logic [           1:0] rest_split_words;

  assign words     = sb_line_words(cb_fmt);
  assign beat_take = beat_valid && beat_ready;
  assign from_rest = (3'(rest_words) == words);
  assign emit      = (lines_left != '0) && (from_rest || held_valid);
  assign consume   = emit && !from_rest;

  // Split of the held beat behind the rest. Words of the rest above its count
  // are stale and masked.
  logic [REST_W-1:0] rest_mask;

  always_comb begin
    rest_mask        = ~({REST_W{1'b1}} << (WORD_BITS * rest_words));
    joined           = (JOIN_W'(held) << (WORD_BITS * rest_words)) | JOIN_W'(rest & rest_mask);
    rest_split       = REST_W'(joined >> (WORD_BITS * words));
    rest_split_words = 2'(3'(rest_words) + 3'd4 - words);
    codes            = from_rest ? AXI_DATA_W'(rest) : joined[AXI_DATA_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cb_fmt   <= fmt;
      cb_shift <= shift;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_left <= '0;
      beats_left <= '0;
    end else if (start) begin
      lines_left <= lines;
      beats_left <= sb_beat_count(lines, fmt);
    end else begin
      lines_left <= lines_left - LINES_W'(emit);
      beats_left <= beats_left - LINES_W'(beat_take);
    end
  end

  // A beat taken in the cycle of start belongs to no CB and is dropped
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      held_valid <= 1'b0;
      rest_words <= '0;
    end else begin
      held_valid <= beat_take || (held_valid && !consume);
      if (emit) begin
        rest_words <= from_rest ? 2'd0 : rest_split_words;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      held <= beat_data;
    end
    if (consume) begin
      rest <= rest_split;
    end
  end

  // ===========================================================================
  // Beat ready
  // ===========================================================================

  // Ready is raised for the next cycle when the beat register will be free or
  // split in that cycle. It stays low while the rest holds a whole line
  // behind a held beat, and once the CB's beats are all taken.
  logic [LINES_W-1:0] beats_next;
  logic               held_next;
  logic [        1:0] rest_words_next;

  always_comb begin
    beats_next      = beats_left - LINES_W'(beat_take);
    held_next       = beat_take || (held_valid && !consume);
    rest_words_next = rest_words;
    if (emit) begin
      rest_words_next = from_rest ? 2'd0 : rest_split_words;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_ready <= 1'b0;
    end else if (start) begin
      beat_ready <= (sb_beat_count(lines, fmt) != '0);
    end else begin
      beat_ready <= (beats_next != '0) && (!held_next || 3'(rest_words_next) != words);
    end
  end

  // ===========================================================================
  // Read-back
  // ===========================================================================

  logic [GROUP_LANES-1:0][LLR_W-1:0] values;

  always_comb begin
    for (int j = 0; j < GROUP_LANES; j++) begin
      unique case (cb_fmt)
        SB_FMT_6: values[j] = read_back(codes[6*j+:6], cb_fmt, cb_shift);
        SB_FMT_4: values[j] = read_back({2'b00, codes[4*j+:4]}, cb_fmt, cb_shift);
        default:  values[j] = codes[LLR_W*j+:LLR_W];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
      line_last  <= 1'b0;
    end else begin
      line_valid <= emit && !start;
      line_last  <= emit && !start && (lines_left == LINES_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      line <= values;
    end
  end

endmodule
