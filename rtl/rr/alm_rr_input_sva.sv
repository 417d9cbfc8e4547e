// =============================================================================
// alm_rr_input_sva.sv : beat and token checks for rate recovery input
// =============================================================================

module alm_rr_input_sva
  import alm_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      in_valid,
    input logic      in_ready,
    input cb_beat_t  in_beat,
    input logic      beat_fire,
    input cb_beat_t  beat,
    input logic      streaming,
    input logic      skip,
    input logic      rmw_ready,
    input cb_token_t rmw_token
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

  // Beats belong to the filled CB, in symbol order
  a_beat_token     : assert property (beat_fire |-> rmw_ready && beat.job == rmw_token.job
                                                    && beat.cb == rmw_token.cb);
  a_beat_symbols   : assert property (beat_fire |-> beat.symbols inside {2'd1, 2'd2});
  a_beat_index     : assert property (beat_fire |-> beat.symbol_index == symbol_count);
  a_beat_first     : assert property (beat_fire |-> beat.first == !in_cb);
  a_skip_fill      : assert property (beat_fire && rmw_token.skip |-> skip);
  a_fire_streaming : assert property (beat_fire |-> streaming);

  // verilog_format: on

endmodule
