// =============================================================================
// alm_pnr_tp_butterfly.sv : deprecoder butterfly with flat ports for layout
// =============================================================================

module alm_pnr_tp_butterfly
  import alm_tp_pkg::*;
  import alm_tp_table_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  tp_radix_t                    in_radix,
    input  tp_dim_t                      in_dim,
    input  logic      [             1:0] in_shift,
    input  logic      [    TP_EXP_W-1:0] in_step,
    input  tp_point_t [TP_RADIX_MAX-1:0] in_point,
    output logic                         out_valid,
    output tp_point_t [TP_RADIX_MAX-1:0] out_point,
    output logic                         out_sat
);

  alm_tp_butterfly u_butterfly (.*);

endmodule
