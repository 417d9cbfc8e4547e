// =============================================================================
// alm_rate_recover_sva.sv : beat, token and flush checks for rate recovery
// =============================================================================

module alm_rate_recover_sva
  import alm_pkg::*;
#(
    parameter int MAX_ROWS = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             in_valid,
    input logic                             in_ready,
    input cb_beat_t                         in_beat,
    input logic                             beat_fire,
    input cb_beat_t                         beat,
    input logic                             streaming,
    input logic                             skip,
    input logic                             rmw_ready,
    input cb_token_t                        rmw_token,
    input logic      [LANE_GROUPS-1:0]      rmw_rd,
    input logic      [LANE_GROUPS-1:0]      rmw_wr,
    input logic                             rmw_done,
    input logic      [   MAX_ROWS-1:0][1:0] row_pushes
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic [E_W-1:0] symbol_count;
  logic           in_cb;
  int             outstanding;
  int             pushed;
  int             written;

  always_comb begin
    pushed  = 0;
    written = 0;
    for (int k = 0; k < MAX_ROWS; k++) begin
      pushed += int'(row_pushes[k]);
    end
    for (int g = 0; g < LANE_GROUPS; g++) begin
      written += int'(rmw_wr[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_count <= '0;
      in_cb        <= 1'b0;
      outstanding  <= 0;
    end else begin
      outstanding <= outstanding + pushed - written;
      if (beat_fire) begin
        symbol_count <= beat.last ? '0 : symbol_count + E_W'(beat.symbols);
        in_cb        <= !beat.last;
      end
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

  // Every flush reaches its bank before the buffer is handed on
  a_no_flush_lost  : assert property (rmw_done |-> outstanding == 0 && pushed == 0);
  a_flush_count    : assert property (outstanding >= 0);
  a_skip_no_write  : assert property (skip && streaming |-> rmw_rd == '0 && rmw_wr == '0);

  // verilog_format: on

endmodule
