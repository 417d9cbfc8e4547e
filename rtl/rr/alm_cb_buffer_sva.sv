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
    input logic      [LANE_GROUPS-1:0][BUF_W-1:0] rmw_rd_buffer,
    input logic      [LANE_GROUPS-1:0][BUF_W-1:0] rmw_wr_buffer,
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

  `include "alm_checker_guard.svh"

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
  a_dec_read_owner : assert property (history_clean(1) && $past(dec_req)
                                      |-> phase_bits[$past(dec_req_buffer)] == PhaseDrain);
  a_dec_column     : assert property (dec_req |-> dec_req_column >= COL_W'(FIRST_COL)
                                                  && dec_req_column < COL_W'(FIRST_COL + CB_WORDS));
  a_wb_owner       : assert property (wb_rd_valid && wb_rd_ready
                                      |-> phase_bits[wb_rd_buffer] == PhaseDrain);
  a_release_owner  : assert property (release_valid |-> phase_bits[release_buffer] == PhaseDrain);
  a_wb_done_owner  : assert property (wb_done |-> phase_bits[wb_buffer] == PhaseDrain);
  a_fill_phase     : assert property (fill_free |-> phase_bits[fill_ptr] == PhaseFill);
  a_combine_phase  : assert property (rmw_ready |-> phase_bits[combine_ptr] == PhaseCombine);

  // The combiner reaches only buffers holding a filled CB
  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_rmw_bank
    a_rmw_rd_phase : assert property (rmw_rd[g] |-> phase_bits[rmw_rd_buffer[g]] == PhaseCombine);
    a_rmw_wr_phase : assert property (rmw_wr[g] |-> phase_bits[rmw_wr_buffer[g]] == PhaseCombine);
  end

  // Decoder priority and fixed read latency
  a_dec_priority   : assert property (history_clean(1) && $past(dec_req) && wb_rd_valid
                                      && ($past(dec_req_buffer) == wb_rd_buffer) |-> !wb_rd_ready);
  a_dec_latency    : assert property (history_clean(COL_READ_LATENCY)
                                      |-> dec_rsp_valid == $past(dec_req, COL_READ_LATENCY));
  a_wb_latency     : assert property (history_clean(2)
                                      |-> wb_rsp_valid == $past(wb_rd_valid && wb_rd_ready, 2));

  // Buffers advance in token order
  a_fill_order     : assert property (fill_done && fill_free && fill_seen
                                      |-> follows(fill_last, fill_token));
  a_enter_order    : assert property (enter && enter_seen |-> follows(enter_last, enter_token));
  a_enter_oldest   : assert property (enter |-> enter_token.job == order_job[order_head]
                                                && enter_token.cb == order_cb[order_head]);
  a_enter_after    : assert property (rmw_done && rmw_ready |=> enter);

  // verilog_format: on

  // ===========================================================================
  // Ownership and rotation against a reference model (also proven formally)
  // ===========================================================================

  localparam logic [1:0] OwnFree = 2'd0;
  localparam logic [1:0] OwnFilled = 2'd1;
  localparam logic [1:0] OwnCombined = 2'd2;
  localparam logic [1:0] OwnDraining = 2'd3;

  logic      [CB_BUFS-1:0][1:0] own_state;
  logic      [CB_BUFS-1:0]      own_dec;
  logic      [CB_BUFS-1:0]      own_wb;
  logic      [CB_BUFS-1:0][1:0] own_age;
  cb_token_t [CB_BUFS-1:0]      own_token;
  logic      [  BUF_W-1:0]      own_fill;
  logic      [  BUF_W-1:0]      own_combine;
  logic      [  BUF_W-1:0]      own_enter;

  function automatic logic [BUF_W-1:0] own_next(logic [BUF_W-1:0] index);
    return (index == BUF_W'(CB_BUFS - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < CB_BUFS; b++) begin
        own_state[b] <= OwnFree;
        own_age[b]   <= 2'd2;
      end
      own_dec     <= '0;
      own_wb      <= '0;
      own_fill    <= '0;
      own_combine <= '0;
      own_enter   <= '0;
    end else begin
      if (fill_done && fill_free) begin
        own_state[own_fill] <= OwnFilled;
        own_token[own_fill] <= fill_token;
        own_fill            <= own_next(own_fill);
      end
      if (rmw_done && rmw_ready) begin
        own_state[own_combine] <= OwnCombined;
        own_combine            <= own_next(own_combine);
      end
      if (enter) begin
        own_state[own_enter] <= OwnDraining;
        own_dec[own_enter]   <= 1'b1;
        own_wb[own_enter]    <= 1'b1;
        own_enter            <= own_next(own_enter);
      end
      if (release_valid) begin
        own_dec[release_buffer] <= 1'b0;
      end
      if (wb_done) begin
        own_wb[wb_buffer] <= 1'b0;
      end
      for (int b = 0; b < CB_BUFS; b++) begin
        if (own_state[b] == OwnDraining && !own_dec[b] && !own_wb[b]) begin
          own_state[b] <= OwnFree;
        end
        if (own_state[b] != OwnFree) begin
          own_age[b] <= '0;
        end else if (own_age[b] != 2'd3) begin
          own_age[b] <= own_age[b] + 1'b1;
        end
      end
    end
  end

  // verilog_format: off

  // Neighbours read and let go only the buffers they were handed
  a_own_dec_read    : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       dec_req |-> own_dec[dec_req_buffer]);
  a_own_dec_release : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       release_valid |-> own_dec[release_buffer]);
  a_own_wb_read     : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       wb_rd_valid |-> own_wb[wb_rd_buffer]);
  a_own_wb_done     : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       wb_done |-> own_wb[wb_buffer]);

  // Filled, combined, drained and written back in that order
  a_own_fill        : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       fill_free |-> fill_ptr == own_fill
                                                     && own_state[own_fill] == OwnFree);
  a_own_refill      : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       own_state[own_fill] == OwnFree && own_age[own_fill] >= 2'd2
                                       |-> fill_free);
  a_own_combine     : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       rmw_ready |-> combine_ptr == own_combine
                                                     && own_state[own_combine] == OwnFilled);
  a_own_enter       : assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                       enter |-> own_state[own_enter] == OwnCombined
                                                 && enter_token.buffer == own_enter
                                                 && enter_token.job == own_token[own_enter].job
                                                 && enter_token.cb == own_token[own_enter].cb
                                                 && enter_token.last_cb == own_token[own_enter].last_cb);

  // verilog_format: on

endmodule
