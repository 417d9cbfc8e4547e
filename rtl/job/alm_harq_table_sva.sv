// =============================================================================
// alm_harq_table_sva.sv : soft-buffer format checks of HARQ classification
// =============================================================================

module alm_harq_table_sva
  import alm_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  classify_valid,
    input logic [     CTX_W-1:0] classify_ctx,
    input logic                  classify_new_ctx,
    input logic                  classify_ndi,
    input sb_fmt_t               classify_sb_fmt,
    input logic [SB_SHIFT_W-1:0] classify_sb_shift,
    input logic                  classify_done,
    input logic                  classify_retx,
    input logic                  classify_lost
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ---------------------------------------------------------------------------
  // Shadow of each context's NDI, format and shift
  // ---------------------------------------------------------------------------

  // Setup waits for each answer before its next request, so one request is
  // open at a time and the shadow is written when the request is taken.
  logic    [  HARQ_CTX-1:0] shadow_valid;
  logic    [  HARQ_CTX-1:0] shadow_ndi;
  sb_fmt_t                  shadow_fmt     [HARQ_CTX];
  logic    [SB_SHIFT_W-1:0] shadow_shift   [HARQ_CTX];
  logic    [SB_SHIFT_W-1:0] request_shift;
  logic                     open_same_data;
  logic                     open_format_change;

  assign request_shift = (classify_sb_fmt == SB_FMT_8) ? '0 : classify_sb_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= '0;
    end else if (classify_valid) begin
      open_same_data <= shadow_valid[classify_ctx] && !classify_new_ctx
          && (shadow_ndi[classify_ctx] == classify_ndi);
      open_format_change <= (shadow_fmt[classify_ctx] != classify_sb_fmt)
          || (shadow_shift[classify_ctx] != request_shift);
      shadow_valid[classify_ctx] <= 1'b1;
      shadow_ndi[classify_ctx]   <= classify_ndi;
      shadow_fmt[classify_ctx]   <= classify_sb_fmt;
      shadow_shift[classify_ctx] <= request_shift;
    end
  end

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // Requests and answers
  // ---------------------------------------------------------------------------

  a_no_bad_format  : assert property (classify_valid |-> classify_sb_fmt != SB_FMT_BAD);
  a_format_lost    : assert property (classify_done && open_same_data && open_format_change
                                      |-> classify_lost && !classify_retx);
  a_retx_same_fmt  : assert property (classify_done && classify_retx
                                      |-> open_same_data && !open_format_change);

  c_format_lost    : cover property (classify_done && open_same_data && open_format_change);
  c_shift_at_8     : cover property (classify_valid && classify_sb_fmt == SB_FMT_8
                                     && classify_sb_shift != '0 && shadow_valid[classify_ctx]
                                     && shadow_fmt[classify_ctx] == SB_FMT_8);

  // verilog_format: on

endmodule
