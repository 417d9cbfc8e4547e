// =============================================================================
// alm_pnr_harq_table.sv : HARQ context table with flat ports for layout
// =============================================================================

`include "alm_pnr_ports.svh"

module alm_pnr_harq_table
  import alm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // classification at setup, in job order
    input  logic                                 classify_valid,
    input  logic                [     CTX_W-1:0] classify_ctx,
    input  logic                                 classify_new_ctx,
    input  logic                [          15:0] classify_rnti,
    input  logic                                 classify_ndi,
    input  logic                                 classify_bg2,
    input  logic                [      ZC_W-1:0] classify_zc,
    input  logic                [  CB_CNT_W-1:0] classify_c,
    input  logic                [     NCB_W-1:0] classify_ncb,
    input  logic                [     COL_W-1:0] classify_hw,
    input  sb_fmt_t                              classify_sb_fmt,
    input  logic                [SB_SHIFT_W-1:0] classify_sb_shift,
    output logic                                 classify_done,
    output logic                                 classify_retx,
    output logic                                 classify_lost,
    output logic                [     COL_W-1:0] classify_hw_old,
    output logic                [     COL_W-1:0] classify_hw_new,
    // slot view
    input  logic                [ JOB_SLOTS-1:0] slot_pending,
    input  logic                [    SLOT_W-1:0] oldest_slot,
    input  logic                [     CTX_W-1:0] slot_ctx         [JOB_SLOTS],
    input  logic                [ JOB_SLOTS-1:0] slot_retx,
    input  logic                [ JOB_SLOTS-1:0] slot_lost,
    output logic                                 wb_set,
    output logic                [    SLOT_W-1:0] wb_set_slot,
    // HARQ manager
    `ALM_PNR_HARQ_CONTEXTS_PORTS(harq)
);

  `ALM_PNR_HARQ_CONTEXTS_WIRES(harq)

  alm_harq_table u_harq_table (.*);

endmodule
