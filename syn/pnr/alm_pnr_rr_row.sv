// =============================================================================
// alm_pnr_rr_row.sv : one rate recovery row with flat ports for layout
// =============================================================================

module alm_pnr_rr_row
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               setup,
    input  logic               final_flush,
    input  logic               active,
    input  logic               advance,
    input  logic               final_fire,
    input  logic               two_symbols,
    input  walk_t              walk,
    input  logic               load,
    input  pos_t               load_pos,
    input  logic   [LLR_W-1:0] llr_first,
    input  logic   [LLR_W-1:0] llr_second,
    input  logic               pop,
    output logic               ok,
    output logic               final_ok,
    output logic               empty,
    output logic               head_valid,
    output flush_t             head,
    output logic   [      1:0] pushed
);

  alm_rr_row u_row (.*);

endmodule
