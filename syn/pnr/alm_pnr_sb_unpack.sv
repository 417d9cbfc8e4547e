// =============================================================================
// alm_pnr_sb_unpack.sv : soft-buffer unpacker with flat ports for layout
// =============================================================================

module alm_pnr_sb_unpack
  import alm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // CB start
    input  logic                              start,
    input  sb_fmt_t                           fmt,
    input  logic [SB_SHIFT_W-1:0]             shift,
    input  logic [10:0]                       lines,
    // packed beats
    input  logic                              beat_valid,
    output logic                              beat_ready,
    input  logic [AXI_DATA_W-1:0]             beat_data,
    // soft-buffer lines
    output logic                              line_valid,
    output logic [GROUP_LANES-1:0][LLR_W-1:0] line,
    output logic                              line_last
);

  alm_sb_unpack u_sb_unpack (.*);

endmodule
