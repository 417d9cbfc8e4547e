// =============================================================================
// alm_cbb_drain_if.sv : draining buffers to the write-back
// =============================================================================

interface alm_cbb_drain_if
  import alm_pkg::*;
();

  // a buffer entered DRAIN with this token, skip already merged
  logic                                   enter;
  cb_token_t                              token;

  // write-back line reads; the decoder's column reads win, and rsp follows
  // an accepted read by two cycles, saturated to LLR_W
  logic                                   rd_valid;
  logic                                   rd_ready;
  logic      [      BUF_W-1:0]            rd_buffer;
  logic      [     WORD_W-1:0]            rd_word;
  logic      [    GROUP_W-1:0]            rd_group;
  logic                                   rsp_valid;
  logic      [GROUP_LANES-1:0][LLR_W-1:0] rsp_llr;

  // write-back has read everything it needs from this buffer
  logic                                   wb_done;
  logic      [      BUF_W-1:0]            wb_buffer;

  modport manager(
      input enter,
      input token,
      output rd_valid,
      input rd_ready,
      output rd_buffer,
      output rd_word,
      output rd_group,
      input rsp_valid,
      input rsp_llr,
      output wb_done,
      output wb_buffer
  );
  modport pool(
      output enter,
      output token,
      input rd_valid,
      output rd_ready,
      input rd_buffer,
      input rd_word,
      input rd_group,
      output rsp_valid,
      output rsp_llr,
      input wb_done,
      input wb_buffer
  );

endinterface
