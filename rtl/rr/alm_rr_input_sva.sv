// =============================================================================
// alm_rr_input_sva.sv : beat and token checks for rate recovery input
// =============================================================================

module alm_rr_input_sva
  import alm_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input cb_beat_t         in_beat,
    input logic             beat_fire,
    input cb_beat_t         beat,
    input logic             streaming,
    input logic             skip,
    input cb_token_t        stream_token,
    input logic             open,
    input cb_token_t        look_token,
    input cb_token_t        filled,
    input logic             back_empty,
    input logic [BUF_W-1:0] drain_buffer,
    input logic             rmw_ready,
    input cb_token_t        rmw_token,
    input logic             rmw_next_ready,
    input cb_token_t        rmw_next_token,
    input logic             rmw_done
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic [E_W-1:0] symbol_count;
  logic           in_cb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_count <= '0;
      in_cb        <= 1'b0;
    end else if (beat_fire) begin
      symbol_count <= beat.last ? '0 : symbol_count + E_W'(beat.symbols);
      in_cb        <= !beat.last;
    end
  end

  // verilog_format: off

  // Input handshake
  a_in_hold        : assert property (in_valid && !in_ready |=> in_valid && $stable(in_beat));

  // Beats belong to the streaming CB, in symbol order
  a_beat_token     : assert property (beat_fire |-> beat.job == stream_token.job
                                                    && beat.cb == stream_token.cb);
  a_beat_symbols   : assert property (beat_fire |-> beat.symbols inside {2'd1, 2'd2});
  a_beat_index     : assert property (beat_fire |-> beat.symbol_index == symbol_count);
  a_beat_first     : assert property (beat_fire |-> beat.first == !in_cb);
  a_skip_fill      : assert property (beat_fire && stream_token.skip |-> skip);
  a_fire_streaming : assert property (beat_fire |-> streaming);

  // The streaming CB owns the filled buffer after the closing one
  a_stream_buffer  : assert property (streaming && back_empty |->
                                      rmw_ready && rmw_token == stream_token);
  a_stream_next    : assert property (streaming && !back_empty |->
                                      rmw_next_ready && rmw_next_token == stream_token);

  // The set-up was made for the CB that is opened
  a_open_token     : assert property (open |-> look_token.job == filled.job
                                               && look_token.cb == filled.cb
                                               && look_token.buffer == filled.buffer);

  // The closing CB is the oldest
  a_done_oldest    : assert property (rmw_done |-> rmw_ready
                                                   && rmw_token.buffer == drain_buffer);

  // verilog_format: on

endmodule
