// =============================================================================
// alm_pnr_sb_pack.sv : soft-buffer packer with flat ports for layout
// =============================================================================

module alm_pnr_sb_pack
  import alm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    // CB start
    input  logic                              start,
    input  sb_fmt_t                           fmt,
    input  logic [SB_SHIFT_W-1:0]             shift,
    // soft-buffer lines
    input  logic                              line_valid,
    input  logic                              line_last,
    input  logic [GROUP_LANES-1:0][LLR_W-1:0] line,
    // packed beats
    output logic                              beat_valid,
    output logic [AXI_DATA_W-1:0]             beat_data,
    output logic                              beat_last
);

  alm_sb_pack u_sb_pack (.*);

endmodule
