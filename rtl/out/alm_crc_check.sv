// =============================================================================
// alm_crc_check.sv : code-block CRC over one column per cycle
// =============================================================================

// The state holds the true remainder times D^(P - Zc + F), because every column
// enters as P bits with lane 0 first and the fillers follow the data as zeros.
// A power of D is a unit modulo the generator, so the state is zero exactly
// when the remainder is.
module alm_crc_check
  import alm_pkg::*;
  import alm_out_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // accepted column
    input  logic                   in_valid,
    input  logic                   in_first,
    input  logic                   in_last,
    input  logic        [   P-1:0] in_bits,
    input  logic        [ZC_W-1:0] in_zc,
    input  logic        [ K_W-1:0] in_k_prime,
    input  crc_sel_e               in_sel,
    input  crc_matrix_t            in_azc,
    // result
    output logic                   crc_valid,
    output logic                   crc_pass
);

  localparam logic [P-1:0][CRC_W-1:0] ColumnM24B = column_matrix(CRC_SEL_24B);
  localparam logic [P-1:0][CRC_W-1:0] ColumnM24A = column_matrix(CRC_SEL_24A);
  localparam logic [P-1:0][CRC_W-1:0] ColumnM16 = column_matrix(CRC_SEL_16);

  // ===========================================================================
  // Stage 0: bits left before the fillers
  // ===========================================================================

  logic [       K_W-1:0] remaining;
  logic [       K_W-1:0] remaining_q;
  logic [LANE_CNT_W-1:0] lanes;

  assign remaining = in_first ? in_k_prime : remaining_q;
  assign lanes     = (remaining > K_W'(in_zc)) ? LANE_CNT_W'(in_zc) : LANE_CNT_W'(remaining);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      remaining_q <= remaining - K_W'(lanes);
    end
  end

  logic                         s1_valid;
  logic                         s1_first;
  logic                         s1_last;
  logic        [         P-1:0] s1_bits;
  logic        [LANE_CNT_W-1:0] s1_lanes;
  crc_sel_e                     s1_sel;
  crc_matrix_t                  azc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_first <= in_first;
      s1_last  <= in_last;
      s1_bits  <= in_bits;
      s1_lanes <= lanes;
      s1_sel   <= in_sel;
    end
    if (in_valid && in_first) begin
      azc_q <= in_azc;
    end
  end

  // ===========================================================================
  // Stage 1: filler mask and data term
  // ===========================================================================

  logic [    P-1:0] masked;
  logic [CRC_W-1:0] term_24b;
  logic [CRC_W-1:0] term_24a;
  logic [CRC_W-1:0] term_16;
  logic [CRC_W-1:0] term;

  for (genvar lane = 0; lane < P; lane++) begin : g_mask
    assign masked[lane] = s1_bits[lane] && (LANE_CNT_W'(lane) < s1_lanes);
  end

  always_comb begin
    term_24b = '0;
    term_24a = '0;
    term_16  = '0;
    for (int lane = 0; lane < P; lane++) begin
      term_24b ^= ColumnM24B[lane] & {CRC_W{masked[lane]}};
      term_24a ^= ColumnM24A[lane] & {CRC_W{masked[lane]}};
      term_16 ^= ColumnM16[lane] & {CRC_W{masked[lane]}};
    end
    case (s1_sel)
      CRC_SEL_24A: term = term_24a;
      CRC_SEL_16:  term = term_16;
      default:     term = term_24b;
    endcase
  end

  logic             s2_valid;
  logic             s2_first;
  logic             s2_last;
  logic [CRC_W-1:0] s2_term;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_first <= s1_first;
      s2_last  <= s1_last;
      s2_term  <= term;
    end
  end

  // ===========================================================================
  // Stage 2: state times A^Zc plus the data term
  // ===========================================================================

  logic [CRC_W-1:0] state_q;
  logic [CRC_W-1:0] advanced;
  logic [CRC_W-1:0] state_next;

  for (genvar row = 0; row < CRC_W; row++) begin : g_advance
    assign advanced[row] = ^(azc_q[row] & state_q);
  end

  assign state_next = s2_first ? s2_term : (advanced ^ s2_term);

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      state_q <= state_next;
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc_valid <= 1'b0;
      crc_pass  <= 1'b0;
    end else begin
      crc_valid <= s2_valid && s2_last;
      crc_pass  <= s2_valid && s2_last && (state_next == '0);
    end
  end

endmodule
