// =============================================================================
// alm_cb_buffer_formal.sv : proof harness for CB buffer ownership and rotation
// =============================================================================

// Sizes: ALM_P = 32 (one lane group), CB_BUFS = 3, CB_WORDS = 66.

// Bank stand-in. The properties below never depend on stored LLRs, so the
// banks are replaced by a free read port to keep the model small.
module alm_ram_1rw #(
    parameter int WORDS = 64,
    parameter int WIDTH = 32,
    localparam int AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign rdata = free_data;

endmodule

module alm_cb_buffer_formal
  import alm_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   fill_clear,
    input logic                                                   fill_wr_valid,
    input logic      [     WORD_W-1:0]                            fill_wr_word,
    input logic      [    GROUP_W-1:0]                            fill_wr_group,
    input logic      [GROUP_LANES-1:0][LLR_W-1:0]                 fill_wr_llr,
    input logic                                                   fill_pending,
    input logic                                                   fill_done,
    input cb_token_t                                              fill_token,
    input logic      [LANE_GROUPS-1:0]                            rmw_rd,
    input logic      [LANE_GROUPS-1:0]                            rmw_wr,
    input logic      [LANE_GROUPS-1:0][      BUF_W-1:0]            rmw_rd_buffer,
    input logic      [LANE_GROUPS-1:0][      BUF_W-1:0]            rmw_wr_buffer,
    input logic      [LANE_GROUPS-1:0][     WORD_W-1:0]            rmw_rd_addr,
    input logic      [LANE_GROUPS-1:0][     WORD_W-1:0]            rmw_wr_addr,
    input logic      [LANE_GROUPS-1:0][GROUP_LANES-1:0][ACC_W-1:0] rmw_wdata,
    input logic                                                   rmw_done,
    input logic                                                   rmw_skip,
    input logic                                                   dec_req,
    input logic      [      BUF_W-1:0]                            dec_req_buffer,
    input logic      [      COL_W-1:0]                            dec_req_column,
    input logic                                                   release_valid,
    input logic      [      BUF_W-1:0]                            release_buffer,
    input logic                                                   wb_rd_valid,
    input logic      [      BUF_W-1:0]                            wb_rd_buffer,
    input logic      [     WORD_W-1:0]                            wb_rd_word,
    input logic      [    GROUP_W-1:0]                            wb_rd_group,
    input logic                                                   wb_done,
    input logic      [      BUF_W-1:0]                            wb_buffer
);

  alm_cbb_fill_if  fill ();
  alm_cbb_rmw_if   rmw ();
  alm_cbb_drain_if drain ();
  alm_cbb_col_if   dec_col ();

  assign fill.clear             = fill_clear;
  assign fill.wr_valid          = fill_wr_valid;
  assign fill.wr_word           = fill_wr_word;
  assign fill.wr_group          = fill_wr_group;
  assign fill.wr_llr            = fill_wr_llr;
  assign fill.pending           = fill_pending;
  assign fill.done              = fill_done;
  assign fill.token             = fill_token;
  assign rmw.rd                 = rmw_rd;
  assign rmw.wr                 = rmw_wr;
  assign rmw.rd_buffer          = rmw_rd_buffer;
  assign rmw.wr_buffer          = rmw_wr_buffer;
  assign rmw.rd_addr            = rmw_rd_addr;
  assign rmw.wr_addr            = rmw_wr_addr;
  assign rmw.wdata              = rmw_wdata;
  assign rmw.done               = rmw_done;
  assign rmw.skip               = rmw_skip;
  assign dec_col.req            = dec_req;
  assign dec_col.req_buffer     = dec_req_buffer;
  assign dec_col.req_column     = dec_req_column;
  assign dec_col.release_valid  = release_valid;
  assign dec_col.release_buffer = release_buffer;
  assign drain.rd_valid         = wb_rd_valid;
  assign drain.rd_buffer        = wb_rd_buffer;
  assign drain.rd_word          = wb_rd_word;
  assign drain.rd_group         = wb_rd_group;
  assign drain.wb_done          = wb_done;
  assign drain.wb_buffer        = wb_buffer;

  alm_cb_buffer dut (.*);

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  m_reset : assume property (@(posedge clk) rst_n == !first);

  // ---------------------------------------------------------------------------
  // Reference model of the rotation
  // ---------------------------------------------------------------------------

  // A buffer is FREE, FILLED (owned by the combiner), COMBINED (about to
  // enter DRAIN) or DRAINING (owned by the decoder and the write-back until
  // both have let it go).
  localparam logic [1:0] Free = 2'd0;
  localparam logic [1:0] Filled = 2'd1;
  localparam logic [1:0] Combined = 2'd2;
  localparam logic [1:0] Draining = 2'd3;

  logic      [CB_BUFS-1:0][1:0] owner;
  logic      [CB_BUFS-1:0]      dec_held;
  logic      [CB_BUFS-1:0]      wb_held;
  logic      [CB_BUFS-1:0][1:0] free_age;
  cb_token_t [CB_BUFS-1:0]      stored;
  logic      [  BUF_W-1:0]      model_fill;
  logic      [  BUF_W-1:0]      model_combine;
  logic      [  BUF_W-1:0]      model_enter;
  logic                         fill_take;
  logic                         combine_take;

  assign fill_take    = fill.done && fill.free;
  assign combine_take = rmw.done && rmw.ready;

  function automatic logic [BUF_W-1:0] rotate(logic [BUF_W-1:0] index);
    return (index == BUF_W'(CB_BUFS - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < CB_BUFS; b++) begin
        owner[b]    <= Free;
        free_age[b] <= 2'd2;
      end
      dec_held      <= '0;
      wb_held       <= '0;
      model_fill    <= '0;
      model_combine <= '0;
      model_enter   <= '0;
    end else begin
      if (fill_take) begin
        owner[model_fill]  <= Filled;
        stored[model_fill] <= fill.token;
        model_fill         <= rotate(model_fill);
      end
      if (combine_take) begin
        owner[model_combine]       <= Combined;
        stored[model_combine].skip <= stored[model_combine].skip || rmw.skip;
        model_combine              <= rotate(model_combine);
      end
      if (drain.enter) begin
        owner[model_enter]    <= Draining;
        dec_held[model_enter] <= 1'b1;
        wb_held[model_enter]  <= 1'b1;
        model_enter           <= rotate(model_enter);
      end
      if (dec_col.release_valid) begin
        dec_held[dec_col.release_buffer] <= 1'b0;
      end
      if (drain.wb_done) begin
        wb_held[drain.wb_buffer] <= 1'b0;
      end
      for (int b = 0; b < CB_BUFS; b++) begin
        if (owner[b] == Draining && !dec_held[b] && !wb_held[b]) begin
          owner[b] <= Free;
        end
        if (owner[b] != Free) begin
          free_age[b] <= '0;
        end else if (free_age[b] != 2'd3) begin
          free_age[b] <= free_age[b] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment: each port keeps its own protocol
  // ---------------------------------------------------------------------------

  m_fill_owner    : assume property (@(posedge clk) !(fill.clear || fill.wr_valid || fill.done)
                                     || fill.free);
  // The combiner may access every filled buffer, and hands on the oldest
  m_rmw_done      : assume property (@(posedge clk) !rmw.done || rmw.ready);

  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_rmw_owner
    m_rmw_read  : assume property (@(posedge clk) !rmw.rd[g]
                                   || (rmw.rd_buffer[g] < BUF_W'(CB_BUFS)
                                       && owner[rmw.rd_buffer[g]] == Filled));
    m_rmw_write : assume property (@(posedge clk) !rmw.wr[g]
                                   || (rmw.wr_buffer[g] < BUF_W'(CB_BUFS)
                                       && owner[rmw.wr_buffer[g]] == Filled));
  end
  m_dec_read      : assume property (@(posedge clk) !dec_col.req
                                     || (dec_col.req_buffer < BUF_W'(CB_BUFS)
                                         && dec_held[dec_col.req_buffer]));
  m_dec_release   : assume property (@(posedge clk) !dec_col.release_valid
                                     || (dec_col.release_buffer < BUF_W'(CB_BUFS)
                                         && dec_held[dec_col.release_buffer]));
  m_wb_read       : assume property (@(posedge clk) !drain.rd_valid
                                     || (drain.rd_buffer < BUF_W'(CB_BUFS)
                                         && wb_held[drain.rd_buffer]));
  m_wb_done       : assume property (@(posedge clk) !drain.wb_done
                                     || (drain.wb_buffer < BUF_W'(CB_BUFS)
                                         && wb_held[drain.wb_buffer]));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Fill: only the next buffer in rotation, and only once the decoder has
  // released it and its write-back has ended
  a_fill_rotation : assert property (@(posedge clk) !rst_n || !fill.free
                                     || (fill.buffer == model_fill && owner[model_fill] == Free));
  a_fill_progress : assert property (@(posedge clk) !rst_n || fill.free
                                     || owner[model_fill] != Free || free_age[model_fill] < 2'd2);

  // Combine: the oldest filled buffer, with the token it was filled with
  a_combine_owner : assert property (@(posedge clk) !rst_n || !rmw.ready
                                     || owner[model_combine] == Filled);
  a_combine_token : assert property (@(posedge clk) !rst_n || !rmw.ready
                                     || rmw.token == {stored[model_combine].job,
                                                      stored[model_combine].cb, model_combine,
                                                      stored[model_combine].skip,
                                                      stored[model_combine].last_cb});
  a_combine_ready : assert property (@(posedge clk) !rst_n || rmw.ready
                                     || owner[model_combine] != Filled);

  // Next: the filled buffer after the oldest, with its token
  a_next_owner    : assert property (@(posedge clk) !rst_n || !rmw.next_ready
                                     || owner[rotate(model_combine)] == Filled);
  a_next_token    : assert property (@(posedge clk) !rst_n || !rmw.next_ready
                                     || rmw.next_token == {stored[rotate(model_combine)].job,
                                                           stored[rotate(model_combine)].cb,
                                                           rotate(model_combine),
                                                           stored[rotate(model_combine)].skip,
                                                           stored[rotate(model_combine)].last_cb});
  a_next_ready    : assert property (@(posedge clk) !rst_n || rmw.next_ready
                                     || owner[rotate(model_combine)] != Filled);

  // Drain: the combined buffer enters once, in order, with its token
  a_enter_owner   : assert property (@(posedge clk) !rst_n || !drain.enter
                                     || owner[model_enter] == Combined);
  a_enter_token   : assert property (@(posedge clk) !rst_n || !drain.enter
                                     || drain.token == {stored[model_enter].job,
                                                        stored[model_enter].cb, model_enter,
                                                        stored[model_enter].skip,
                                                        stored[model_enter].last_cb});
  a_enter_once    : assert property (@(posedge clk) !rst_n || drain.enter
                                     || owner[model_enter] != Combined || $past(combine_take)
                                     || first);

  // Decoder reads are never refused by the write-back
  a_dec_first     : assert property (@(posedge clk) !rst_n || !$past(dec_col.req) || first
                                     || !drain.rd_valid
                                     || drain.rd_buffer != $past(dec_col.req_buffer)
                                     || !drain.rd_ready);

endmodule
