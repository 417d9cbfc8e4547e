// =============================================================================
// alm_tp_pkg.sv : transform deprecoder widths and types
// =============================================================================

package alm_tp_pkg;

  import alm_pkg::*;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------

  localparam int TP_W         = 18;
  localparam int TP_TW_W      = 16;
  localparam int TP_RADIX_MAX = 5;
  localparam int TP_STAGES    = 7;
  localparam int TP_EXP_W     = 10;

  // Butterfly, in_valid to out_valid
  localparam int TP_BFLY_LATENCY = 6;

  typedef struct packed {
    logic signed [TP_W-1:0] re;
    logic signed [TP_W-1:0] im;
  } tp_point_t;

  typedef enum logic [1:0] {
    TP_RADIX_2,
    TP_RADIX_3,
    TP_RADIX_4,
    TP_RADIX_5
  } tp_radix_t;

  typedef enum logic [1:0] {
    TP_DIM_1,
    TP_DIM_2,
    TP_DIM_3
  } tp_dim_t;

  // ---------------------------------------------------------------------------
  // Symbol buffers
  // ---------------------------------------------------------------------------

  // A point lies in bank (sum of all its position digits) mod 5, at address
  // ((b1 mod N1/4) * N2 + b2) * N3 + b3. The digit left out of the address is
  // the top radix-4 digit of dimension 1, so a bank holds M_sc / 4 words.
  localparam int TP_POINTS     = 3240;
  localparam int TP_BANKS      = 5;
  localparam int TP_BANK_WORDS = TP_POINTS / 4;
  localparam int TP_ADDR_W     = $clog2(TP_BANK_WORDS);
  localparam int TP_BUFS       = 3;

  // Engine bank ports: read data returns TP_RD_LATENCY cycles after rd_en,
  // and a read sees every write issued at least one cycle before it
  localparam int TP_RD_LATENCY = 3;

endpackage
