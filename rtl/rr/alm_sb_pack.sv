// =============================================================================
// alm_sb_pack.sv : soft-buffer line compression and beat packing
// =============================================================================

module alm_sb_pack
  import alm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  sb_fmt_t                           fmt,
    input  logic [SB_SHIFT_W-1:0]             shift,
    input  logic                              line_valid,
    input  logic                              line_last,
    input  logic [GROUP_LANES-1:0][LLR_W-1:0] line,
    output logic                              beat_valid,
    output logic [AXI_DATA_W-1:0]             beat_data,
    output logic                              beat_last
);

  localparam int WORD_BITS  = 64;
  localparam int CARRY_W    = AXI_DATA_W - WORD_BITS;
  localparam int JOIN_W     = AXI_DATA_W + CARRY_W;
  localparam int CODE6_W    = GROUP_LANES * 6;
  localparam int CODE4_W    = GROUP_LANES * 4;

  // Code of one value: sign(v) * min((|v| + h) >> s, limit). For s > 0 a
  // negative value is rounded as (v + h - 1) >>> s, which equals the rule
  // above without taking |v| first, so one adder sits ahead of the clamp.
  function automatic logic [5:0] compress(logic [LLR_W-1:0] value, logic four,
                                          logic [SB_SHIFT_W-1:0] shift_by);
    logic signed [9:0] bias;
    logic signed [9:0] rounded;
    logic signed [9:0] scaled;
    logic signed [9:0] limit;
    unique case (shift_by)
      2'd0:    bias = 10'sd0;
      2'd1:    bias = value[LLR_W-1] ? 10'sd0 : 10'sd1;
      2'd2:    bias = value[LLR_W-1] ? 10'sd1 : 10'sd2;
      default: bias = value[LLR_W-1] ? 10'sd3 : 10'sd4;
    endcase
    rounded = signed'({{2{value[LLR_W-1]}}, value}) + bias;
    scaled  = rounded >>> shift_by;
    limit   = four ? 10'sd7 : 10'sd31;
    if (scaled > limit) begin
      scaled = limit;
    end else if (scaled < -limit) begin
      scaled = -limit;
    end
    return scaled[5:0];
  endfunction

  // ===========================================================================
  // Format and shift of the CB
  // ===========================================================================

  sb_fmt_t               cb_fmt;
  logic [SB_SHIFT_W-1:0] cb_shift;
  sb_fmt_t               code_fmt;
  logic [SB_SHIFT_W-1:0] code_shift;

  always_ff @(posedge clk) begin
    if (start) begin
      cb_fmt   <= fmt;
      cb_shift <= shift;
    end
  end

  // A first line in the cycle of start is coded with the new format
  assign code_fmt   = start ? fmt : cb_fmt;
  assign code_shift = start ? shift : cb_shift;

  // ===========================================================================
  // Compressors
  // ===========================================================================

  logic [GROUP_LANES-1:0][5:0] codes;
  logic [     CODE6_W-1:0]     codes6;
  logic [     CODE4_W-1:0]     codes4;
  logic [  AXI_DATA_W-1:0]     coded;

  always_comb begin
    for (int j = 0; j < GROUP_LANES; j++) begin
      codes[j]        = compress(line[j], code_fmt == SB_FMT_4, code_shift);
      codes6[6*j+:6]  = codes[j];
      codes4[4*j+:4]  = codes[j][3:0];
    end
    unique case (code_fmt)
      SB_FMT_6: coded = AXI_DATA_W'(codes6);
      SB_FMT_4: coded = AXI_DATA_W'(codes4);
      default:  coded = line;
    endcase
  end

  logic                  code_valid;
  logic                  code_last;
  logic                  code_start;
  logic [           2:0] code_words;
  logic [AXI_DATA_W-1:0] code_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_valid <= 1'b0;
      code_last  <= 1'b0;
      code_start <= 1'b0;
    end else begin
      code_valid <= line_valid;
      code_last  <= line_valid && line_last;
      code_start <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid) begin
      code_line  <= coded;
      code_words <= sb_line_words(code_fmt);
    end
  end

  // ===========================================================================
  // Line-to-beat gearbox
  // ===========================================================================

  // The carry holds the codes that wait for a beat, low-aligned in whole
  // 64-bit words. Bits above its words are kept zero, so a partial last beat
  // leaves with zero bytes past its last line.
  //
  // Start is taken in line order, one cycle late. It can come in the cycle
  // after a CB's last line, where it meets that CB's flush, and the flush
  // empties the carry in any case.
  logic [CARRY_W-1:0] carry;
  logic [        1:0] carry_words;
  logic [CARRY_W-1:0] kept;
  logic [        1:0] kept_words;
  logic               flush;
  logic [        2:0] total;
  logic [ JOIN_W-1:0] joined;
  logic               full;

  assign kept       = code_start ? '0 : carry;
  assign kept_words = code_start ? '0 : carry_words;
  assign total      = 3'(kept_words) + code_words;
  assign full       = total[2];
  assign joined     = (JOIN_W'(code_line) << (WORD_BITS * kept_words)) | JOIN_W'(kept);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (code_start && !code_valid)) begin
      carry       <= '0;
      carry_words <= '0;
      flush       <= 1'b0;
    end else if (code_valid) begin
      if (full) begin
        carry       <= joined[JOIN_W-1:AXI_DATA_W];
        carry_words <= total[1:0];
        flush       <= code_last && (total[1:0] != '0);
      end else if (code_last) begin
        carry       <= '0;
        carry_words <= '0;
      end else begin
        carry       <= joined[CARRY_W-1:0];
        carry_words <= total[1:0];
      end
    end
  end

  // ===========================================================================
  // Beat register
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_last  <= 1'b0;
    end else begin
      beat_valid <= flush || (code_valid && (full || code_last));
      beat_last  <= flush || (code_valid && code_last && (!full || total[1:0] == '0));
    end
  end

  always_ff @(posedge clk) begin
    if (flush) begin
      beat_data <= AXI_DATA_W'(carry);
    end else if (code_valid) begin
      beat_data <= joined[AXI_DATA_W-1:0];
    end
  end

endmodule
