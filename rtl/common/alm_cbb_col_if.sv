// =============================================================================
// alm_cbb_col_if.sv : decoder column reads from a draining CB buffer
// =============================================================================

interface alm_cbb_col_if
  import alm_pkg::*;
();

  // One column of all lanes, saturated to LLR_W, never refused. At the pool
  // rsp_valid follows req by COL_READ_LATENCY cycles, and at a core behind the
  // dispatch by CORE_COL_LATENCY. Only a buffer named by a taken, unreleased
  // token may be read, and release_valid comes after its last rsp_valid.
  logic                        req;
  logic [BUF_W-1:0]            req_buffer;
  logic [COL_W-1:0]            req_column;
  logic                        rsp_valid;
  logic [P-1:0][LLR_W-1:0]     rsp_llr;

  // decoder has copied every column it needs from this buffer
  logic                        release_valid;
  logic [BUF_W-1:0]            release_buffer;

  modport decoder(output req, output req_buffer, output req_column, input rsp_valid,
                  input rsp_llr, output release_valid, output release_buffer);
  modport pool(input req, input req_buffer, input req_column, output rsp_valid,
               output rsp_llr, input release_valid, input release_buffer);

endinterface
