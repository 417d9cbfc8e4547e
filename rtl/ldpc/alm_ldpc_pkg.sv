// =============================================================================
// alm_ldpc_pkg.sv : LDPC decoder widths, memory sizes and control types
// =============================================================================

package alm_ldpc_pkg;

  import alm_pkg::*;

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------

  localparam int Q_W = APP_W + 1;
  localparam int R_W = C2V_W + 1;
  localparam int MAG_W = 8;
  localparam int POS_W = 5;
  localparam int ROT_W = ZC_W;
  localparam int ZC_CMP_W = ZC_W + 1;

  localparam logic signed [APP_W-1:0] APP_MAX = (APP_W)'((1 << (APP_W - 1)) - 1);
  localparam logic [MAG_W-1:0] MAG_MAX = '1;
  localparam logic [C2V_W-1:0] C2V_MAX = '1;

  // ---------------------------------------------------------------------------
  // Memories
  // ---------------------------------------------------------------------------

  localparam int POST_WORDS = 68;
  localparam int POST_ADDR_W = COL_W;
  localparam int Q_BANK_WORDS = 20;
  localparam int Q_WORDS = 2 * Q_BANK_WORDS;
  localparam int Q_ADDR_W = $clog2(Q_WORDS);
  localparam int CHECK_WORDS = ROWS_BG1;
  localparam int CHECK_ADDR_W = ROW_W;

  // Q word of one lane: Q and the sign of the posterior it was taken from
  localparam int Q_LANE_W = Q_W + 1;

  // ---------------------------------------------------------------------------
  // Compressed check message of one lane
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [MAX_DEGREE-1:0] negative;
    logic [POS_W-1:0]      index;
    logic [C2V_W-1:0]      mag2;
    logic [C2V_W-1:0]      mag1;
  } check_msg_t;

  localparam int MSG_W = $bits(check_msg_t);

  // ---------------------------------------------------------------------------
  // Pipeline timing shared by the sequencer and the datapath
  // ---------------------------------------------------------------------------

  // Cycles from a layer's last read issue to its check-message write
  localparam int CHECK_WRITE_LATENCY = 5;

  // ---------------------------------------------------------------------------
  // Sequencer to datapath
  // ---------------------------------------------------------------------------

  // One posterior read: an edge of a layer, or a readout column
  typedef struct packed {
    logic             readout;
    logic [COL_W-1:0] column;
    logic [ROT_W-1:0] rotate;
    logic [POS_W-1:0] position;
    logic [ROW_W-1:0] row;
    logic             first;
    logic             last;
    logic             first_iteration;
    logic             bank;
  } read_op_t;

  // One copy-in write; fill_from is the first filler lane of the column
  typedef struct packed {
    logic                zero;
    logic [COL_W-1:0]    column;
    logic [ZC_CMP_W-1:0] fill_from;
  } copy_op_t;

endpackage
