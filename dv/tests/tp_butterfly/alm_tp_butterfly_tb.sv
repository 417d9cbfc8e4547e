// =============================================================================
// alm_tp_butterfly_tb.sv : flat test wrapper for the deprecoder butterfly
// =============================================================================

// Lane q of in_point and out_point sits in bits 36q + 35 to 36q, with I in
// the upper 18 bits. in_radix is 0 to 3 for radix 2, 3, 4, 5 and in_dim 0 to
// 2 for the tables of 1024, 729 and 125 points.

module alm_tp_butterfly_tb
  import alm_tp_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    input  logic [                               1:0] in_radix,
    input  logic [                               1:0] in_dim,
    input  logic [                               1:0] in_shift,
    input  logic [                      TP_EXP_W-1:0] in_step,
    input  logic [TP_RADIX_MAX*$bits(tp_point_t)-1:0] in_point,
    output logic                                      out_valid,
    output logic [TP_RADIX_MAX*$bits(tp_point_t)-1:0] out_point,
    output logic                                      out_sat
);

  alm_tp_butterfly u_butterfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_radix (tp_radix_t'(in_radix)),
      .in_dim   (tp_dim_t'(in_dim)),
      .in_shift (in_shift),
      .in_step  (in_step),
      .in_point (in_point),
      .out_valid(out_valid),
      .out_point(out_point),
      .out_sat  (out_sat)
  );

endmodule
