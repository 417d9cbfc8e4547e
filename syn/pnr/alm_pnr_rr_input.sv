// =============================================================================
// alm_pnr_rr_input.sv : rate recovery input and sequencing with flat ports for layout
// =============================================================================

module alm_pnr_rr_input
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      in_valid,
    output logic                                      in_ready,
    input  cb_beat_t                                  in_data,
    input  logic      [  JOB_SLOTS-1:0]               slot_abort,
    output logic      [     SLOT_W-1:0]               head_slot,
    input  rr_slot_t                                  head_param,
    input  cb_token_t                                 rmw_token,
    input  cb_token_t                                 rmw_next_token,
    input  cb_token_t                                 rmw_fill_token,
    input  logic                                      rmw_ready,
    input  logic                                      rmw_next_ready,
    input  logic                                      rmw_fill_pending,
    output logic                                      rmw_done,
    output logic                                      rmw_skip,
    output logic                                      start,
    output logic                                      setup,
    output logic      [            3:0]               qm,
    output logic      [      NCB_W-1:0]               ncb_free,
    output logic      [      NCB_W-1:0]               fill_start,
    output logic      [        K_W-1:0]               filler,
    output logic      [       ZC_W-1:0]               zc,
    output logic      [      NCB_W-1:0]               row_offset,
    output walk_t                                     walk,
    input  logic                                      setup_done,
    input  logic                                      load_valid,
    input  logic      [ROW_INDEX_W-1:0]               load_row,
    output logic      [   MAX_ROWS-1:0]               row_load,
    output logic                                      open,
    output logic                                      close,
    output logic                                      skip,
    output logic      [      BUF_W-1:0]               buffer,
    output walk_t                                     stream_walk,
    output logic      [   MAX_ROWS-1:0]               row_active,
    output logic                                      advance,
    output logic                                      two_symbols,
    output logic      [   MAX_ROWS-1:0][   LLR_W-1:0] llr_first,
    output logic      [   MAX_ROWS-1:0][   LLR_W-1:0] llr_second,
    input  logic      [   MAX_ROWS-1:0]               row_ok,
    output logic      [   MAX_ROWS-1:0]               pop,
    input  logic      [LANE_GROUPS-1:0][MAX_ROWS-1:0] grant,
    output logic      [      BUF_W-1:0]               drain_buffer,
    input  logic      [   MAX_ROWS-1:0]               row_busy,
    input  logic      [LANE_GROUPS-1:0]               bank_busy
);

  alm_rr_input u_input (.*);

endmodule
