// =============================================================================
// alm_cb_buffer_sva.sv : ownership and rotation checks for the CB buffers
// =============================================================================

module alm_cb_buffer_sva
  import alm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic      [    CB_BUFS-1:0][1:0] phase_bits,
    input logic      [      BUF_W-1:0]      fill_ptr,
    input logic      [      BUF_W-1:0]      combine_ptr,
    input logic                             fill_free,
    input logic                             fill_clear,
    input logic                             fill_wr_valid,
    input logic                             fill_done,
    input cb_token_t                        fill_token,
    input logic                             rmw_ready,
    input logic      [LANE_GROUPS-1:0]      rmw_rd,
    input logic      [LANE_GROUPS-1:0]      rmw_wr,
    input logic                             rmw_done,
    input logic                             enter,
    input cb_token_t                        enter_token,
    input logic                             dec_req,
    input logic      [      BUF_W-1:0]      dec_req_buffer,
    input logic      [      COL_W-1:0]      dec_req_column,
    input logic                             dec_rsp_valid,
    input logic                             release_valid,
    input logic      [      BUF_W-1:0]      release_buffer,
    input logic                             wb_rd_valid,
    input logic                             wb_rd_ready,
    input logic      [      BUF_W-1:0]      wb_rd_buffer,
    input logic                             wb_rsp_valid,
    input logic                             wb_done,
    input logic      [      BUF_W-1:0]      wb_buffer
);

  localparam logic [1:0] PhaseFill = 2'd0;
  localparam logic [1:0] PhaseCombine = 2'd1;
  localparam logic [1:0] PhaseDrain = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  // Random start: the simulator may show a rising edge at time zero, before
  // any register was reset, so the checks take only the edges that follow a
  // low clock.
  bit clock_low = 1'b0;
  always @(negedge clk) clock_low <= 1'b1;
  default disable iff (rst_n !== 1'b1 || !clock_low);

  // Token order: next CB of the job, or CB 0 after a last CB
  function automatic logic follows(cb_token_t previous, cb_token_t current);
    if (previous.last_cb) begin
      return current.cb == '0 && current.job != previous.job;
    end
    return current.job == previous.job && current.cb == previous.cb + 1'b1;
  endfunction

  cb_token_t             fill_last;
  logic                  fill_seen;
  cb_token_t             enter_last;
  logic                  enter_seen;
  job_tag_t              order_job  [CB_BUFS];
  logic      [ CB_W-1:0] order_cb   [CB_BUFS];
  logic      [BUF_W-1:0] order_head;
  logic      [BUF_W-1:0] order_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_seen  <= 1'b0;
      enter_seen <= 1'b0;
      order_head <= '0;
      order_tail <= '0;
    end else begin
      if (fill_done && fill_free) begin
        fill_seen             <= 1'b1;
        fill_last             <= fill_token;
        order_job[order_tail] <= fill_token.job;
        order_cb[order_tail]  <= fill_token.cb;
        order_tail            <= (order_tail == BUF_W'(CB_BUFS - 1)) ? '0 : order_tail + 1'b1;
      end
      if (enter) begin
        enter_seen <= 1'b1;
        enter_last <= enter_token;
        order_head <= (order_head == BUF_W'(CB_BUFS - 1)) ? '0 : order_head + 1'b1;
      end
    end
  end

  // verilog_format: off

  // Each buffer is in exactly one phase
  for (genvar b = 0; b < CB_BUFS; b++) begin : g_phase
    a_phase_legal : assert property (phase_bits[b] != 2'd3);
  end

  // Only the owner of a phase touches its buffer
  a_fill_owner     : assert property ((fill_clear || fill_wr_valid || fill_done) |-> fill_free);
  a_fill_no_mix    : assert property (!(fill_clear && fill_wr_valid));
  a_rmw_owner      : assert property (((|rmw_rd) || (|rmw_wr) || rmw_done) |-> rmw_ready);
  a_rmw_one_access : assert property ((rmw_rd & rmw_wr) == '0);
  a_dec_owner      : assert property (dec_req |-> phase_bits[dec_req_buffer] == PhaseDrain);
  a_dec_read_owner : assert property ($past(dec_req) |-> phase_bits[$past(dec_req_buffer)] == PhaseDrain);
  a_dec_column     : assert property (dec_req |-> dec_req_column >= COL_W'(FIRST_COL)
                                                  && dec_req_column < COL_W'(FIRST_COL + CB_WORDS));
  a_wb_owner       : assert property (wb_rd_valid && wb_rd_ready
                                      |-> phase_bits[wb_rd_buffer] == PhaseDrain);
  a_release_owner  : assert property (release_valid |-> phase_bits[release_buffer] == PhaseDrain);
  a_wb_done_owner  : assert property (wb_done |-> phase_bits[wb_buffer] == PhaseDrain);
  a_fill_phase     : assert property (fill_free |-> phase_bits[fill_ptr] == PhaseFill);
  a_combine_phase  : assert property (rmw_ready |-> phase_bits[combine_ptr] == PhaseCombine);

  // Decoder priority and fixed read latency
  a_dec_priority   : assert property ($past(dec_req) && wb_rd_valid
                                      && ($past(dec_req_buffer) == wb_rd_buffer) |-> !wb_rd_ready);
  a_dec_latency    : assert property (dec_rsp_valid == $past(dec_req, 3));
  a_wb_latency     : assert property (wb_rsp_valid == $past(wb_rd_valid && wb_rd_ready, 2));

  // Buffers advance in token order
  a_fill_order     : assert property (fill_done && fill_free && fill_seen
                                      |-> follows(fill_last, fill_token));
  a_enter_order    : assert property (enter && enter_seen |-> follows(enter_last, enter_token));
  a_enter_oldest   : assert property (enter |-> enter_token.job == order_job[order_head]
                                                && enter_token.cb == order_cb[order_head]);
  a_enter_after    : assert property (rmw_done && rmw_ready |=> enter);

  // verilog_format: on

endmodule
