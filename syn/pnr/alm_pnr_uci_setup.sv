// =============================================================================
// alm_pnr_uci_setup.sv : UCI section setup with flat ports for layout
// =============================================================================

module alm_pnr_uci_setup
  import alm_pkg::*;
  import alm_job_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // descriptor capture
    input  logic                           capture,
    input  logic       [DESC_WORDS*32-1:0] desc_words,
    input  logic                           desc_skip,
    // job fields held by job setup
    input  logic       [        NRE_W-1:0] n_re,
    input  logic       [              1:0] layers_minus_1,
    input  logic       [              3:0] qm,
    input  logic                           tp_en,
    input  logic       [        MSC_W-1:0] tp_msc,
    // setup steps
    input  logic                           step_idle,
    input  logic                           step_decode,
    input  logic                           step_counts,
    input  logic                           step_scan,
    input  logic                           step_need,
    input  logic                           step_check,
    output logic                           scan_done,
    // results
    output logic                           uci_en,
    output logic                           error,
    output logic       [        NRE_W-1:0] n_re_sch,
    input  logic                           reject,
    output uci_param_t                     uci_param
);

  alm_uci_setup u_uci_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .capture       (capture),
      .desc_words    (desc_words),
      .desc_skip     (desc_skip),
      .n_re          (n_re),
      .layers_minus_1(layers_minus_1),
      .qm            (qm),
      .tp_en         (tp_en),
      .tp_msc        (tp_msc),
      .step_idle     (step_idle),
      .step_decode   (step_decode),
      .step_counts   (step_counts),
      .step_scan     (step_scan),
      .step_need     (step_need),
      .step_check    (step_check),
      .scan_done     (scan_done),
      .uci_en        (uci_en),
      .error         (error),
      .n_re_sch      (n_re_sch),
      .reject        (reject),
      .uci_param     (uci_param)
  );

endmodule
