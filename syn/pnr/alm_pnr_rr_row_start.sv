// =============================================================================
// alm_pnr_rr_row_start.sv : rate recovery row starts with flat ports for layout
// =============================================================================

module alm_pnr_rr_row_start
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   setup,
    input  logic [            3:0] qm,
    input  logic [      NCB_W-1:0] start_q,
    input  logic [      NCB_W-1:0] row_offset,
    input  logic [      NCB_W-1:0] ncb_free,
    input  logic [      NCB_W-1:0] fill_start,
    input  logic [        K_W-1:0] filler,
    input  logic [       ZC_W-1:0] zc,
    output logic                   done,
    output logic                   load_valid,
    output logic [ROW_INDEX_W-1:0] load_row,
    output pos_t                   load_pos
);

  alm_rr_row_start u_row_start (.*);

endmodule
