// =============================================================================
// alm_pnr_job_setup.sv : job set-up with flat ports for layout
// =============================================================================

module alm_pnr_job_setup
  import alm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // fetched descriptor
    input  logic                           desc_valid,
    output logic                           desc_ready,
    input  logic       [DESC_WORDS*32-1:0] desc_words,
    input  logic       [             15:0] desc_index,
    input  logic                           desc_skip,
    input  logic       [       CLIP_W-1:0] desc_llr_clip,
    input  logic       [     OFFSET_W-1:0] desc_ms_offset,
    // HARQ classification
    output logic                           classify_valid,
    output logic       [        CTX_W-1:0] classify_ctx,
    output logic                           classify_new_ctx,
    output logic       [             15:0] classify_rnti,
    output logic                           classify_ndi,
    output logic                           classify_bg2,
    output logic       [         ZC_W-1:0] classify_zc,
    output logic       [     CB_CNT_W-1:0] classify_c,
    output logic       [        NCB_W-1:0] classify_ncb,
    output logic       [        COL_W-1:0] classify_hw,
    output sb_fmt_t                        classify_sb_fmt,
    output logic       [   SB_SHIFT_W-1:0] classify_sb_shift,
    input  logic                           classify_done,
    input  logic                           classify_retx,
    input  logic                           classify_lost,
    input  logic       [        COL_W-1:0] classify_hw_old,
    input  logic       [        COL_W-1:0] classify_hw_new,
    // slot write
    output logic                           slot_write,
    output job_param_t                     slot_param,
    output uci_param_t                     uci_param
);

  alm_job_setup u_job_setup (.*);

endmodule
