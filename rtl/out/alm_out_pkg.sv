// =============================================================================
// alm_out_pkg.sv : CRC matrices and types of the output unit
// =============================================================================

package alm_out_pkg;

  import alm_pkg::*;

  // ---------------------------------------------------------------------------
  // Polynomials
  // ---------------------------------------------------------------------------

  // Generator polynomials without the leading term, bit i = coefficient of D^i
  localparam logic [CRC_W-1:0] POLY_CRC24A = 24'h864CFB;
  localparam logic [CRC_W-1:0] POLY_CRC24B = 24'h800063;
  localparam logic [CRC_W-1:0] POLY_CRC16 = 24'h001021;

  localparam int CRC16_W = 16;

  typedef enum logic [1:0] {
    CRC_SEL_24B = 2'd0,
    CRC_SEL_24A = 2'd1,
    CRC_SEL_16  = 2'd2
  } crc_sel_e;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int CHUNK_W = 64;
  localparam int CHUNK_CNT_W = $clog2(CHUNK_W) + 1;
  localparam int BYTE_CNT_W = TBS_W - 3;
  localparam int CB_COLS_MAX = SYS_COLS_BG1;
  localparam int BIT_BUF_WORDS = 2 * CB_COLS_MAX;
  localparam int BIT_BUF_AW = $clog2(BIT_BUF_WORDS);
  localparam int LANE_CNT_W = $clog2(P + 1);

  // ---------------------------------------------------------------------------
  // Internal beats
  // ---------------------------------------------------------------------------

  // committed or skipped CB waiting for desegmentation, in its core's queue
  typedef struct packed {
    job_tag_t          job;
    logic [CB_W-1:0]   cb;
    logic [CORE_W-1:0] core;
    logic              half;
    logic              skip;
    logic              crc_ok;
    logic [ITER_W-1:0] iterations;
    logic              last_cb;
  } deseg_cb_t;

  // up to 64 data bits of one CB, first bit in bit 0, unused bits zero
  typedef struct packed {
    job_tag_t               job;
    logic [CB_W-1:0]        cb;
    logic [CHUNK_W-1:0]     bits;
    logic [CHUNK_CNT_W-1:0] count;
    logic                   cb_end;
    logic                   job_end;
    logic                   skip;
    logic                   crc_ok;
    logic [ITER_W-1:0]      iterations;
  } deseg_chunk_t;

  // ---------------------------------------------------------------------------
  // GF(2) helpers
  // ---------------------------------------------------------------------------

  function automatic logic [CRC_W-1:0] poly_of(crc_sel_e sel);
    case (sel)
      CRC_SEL_24A: return POLY_CRC24A;
      CRC_SEL_16:  return POLY_CRC16;
      default:     return POLY_CRC24B;
    endcase
  endfunction

  function automatic int degree_of(crc_sel_e sel);
    return (sel == CRC_SEL_16) ? CRC16_W : CRC_W;
  endfunction

  // Remainder times D, modulo the generator
  function automatic logic [CRC_W-1:0] times_d(logic [CRC_W-1:0] rem, crc_sel_e sel);
    logic [CRC_W-1:0] shifted;
    logic             carry;
    carry   = rem[degree_of(sel)-1];
    shifted = rem << 1;
    if (sel == CRC_SEL_16) begin
      shifted[CRC_W-1:CRC16_W] = '0;
    end
    return carry ? (shifted ^ poly_of(sel)) : shifted;
  endfunction

  // Lane i of a P-bit column contributes D^(P-1-i)
  function automatic logic [P-1:0][CRC_W-1:0] column_matrix(crc_sel_e sel);
    logic [    P-1:0][CRC_W-1:0] matrix;
    logic [CRC_W-1:0]            rem;
    rem = CRC_W'(1);
    for (int lane = P - 1; lane >= 0; lane--) begin
      matrix[lane] = rem;
      rem          = times_d(rem, sel);
    end
    return matrix;
  endfunction

  // Word bit j contributes D^(63-j)
  function automatic logic [CHUNK_W-1:0][CRC_W-1:0] word_matrix(crc_sel_e sel);
    logic [CHUNK_W-1:0][CRC_W-1:0] matrix;
    logic [  CRC_W-1:0]            rem;
    rem = CRC_W'(1);
    for (int bit_index = CHUNK_W - 1; bit_index >= 0; bit_index--) begin
      matrix[bit_index] = rem;
      rem               = times_d(rem, sel);
    end
    return matrix;
  endfunction

  // State bit c contributes D^(64+c)
  function automatic logic [CRC_W-1:0][CRC_W-1:0] state_matrix(crc_sel_e sel);
    logic [CRC_W-1:0][CRC_W-1:0] matrix;
    logic [CRC_W-1:0]            rem;
    rem = CRC_W'(1);
    for (int step = 0; step < CHUNK_W; step++) begin
      rem = times_d(rem, sel);
    end
    for (int column = 0; column < CRC_W; column++) begin
      matrix[column] = (column < degree_of(sel)) ? rem : '0;
      rem            = times_d(rem, sel);
    end
    return matrix;
  endfunction

endpackage
