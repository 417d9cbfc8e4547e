// =============================================================================
// alm_cbb_fill_if.sv : HARQ manager fills the next CB buffer
// =============================================================================

interface alm_cbb_fill_if
  import alm_pkg::*;
();

  // buffer at the fill pointer is free
  logic                                   free;
  logic      [      BUF_W-1:0]            buffer;

  // clear every valid bit of that buffer in one cycle
  logic                                   clear;

  // one stored line, sign-extended by the pool
  logic                                   wr_valid;
  logic      [     WORD_W-1:0]            wr_word;
  logic      [    GROUP_W-1:0]            wr_group;
  logic      [GROUP_LANES-1:0][LLR_W-1:0] wr_llr;

  // fill finished, the buffer moves to COMBINE with this token; while a
  // fill is pending the token already holds its job and CB
  logic                                   pending;
  logic                                   done;
  cb_token_t                              token;

  modport manager(
      input free,
      input buffer,
      output clear,
      output wr_valid,
      output wr_word,
      output wr_group,
      output wr_llr,
      output pending,
      output done,
      output token
  );
  modport pool(
      output free,
      output buffer,
      input clear,
      input wr_valid,
      input wr_word,
      input wr_group,
      input wr_llr,
      input pending,
      input done,
      input token
  );

endinterface
