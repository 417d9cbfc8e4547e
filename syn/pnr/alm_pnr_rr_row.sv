// =============================================================================
// alm_pnr_rr_row.sv : one rate recovery row with flat ports for layout
// =============================================================================

module alm_pnr_rr_row
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               open,
    input  logic               close,
    input  logic               active,
    input  logic               advance,
    input  logic               two_symbols,
    input  walk_t              walk,
    input  logic   [BUF_W-1:0] buffer,
    input  walk_t              next_walk,
    input  logic               load,
    input  pos_t               load_pos,
    input  logic   [LLR_W-1:0] llr_first,
    input  logic   [LLR_W-1:0] llr_second,
    input  logic               pop,
    input  logic   [BUF_W-1:0] drain_buffer,
    output logic               ok,
    output logic               drain_busy,
    output logic               head_valid,
    output flush_t             head,
    output logic   [      1:0] pushed
);

  alm_rr_row u_row (.*);

endmodule
