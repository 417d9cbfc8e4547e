// =============================================================================
// alm_rate_recover_sva.sv : flush accounting checks for rate recovery
// =============================================================================

module alm_rate_recover_sva
  import alm_pkg::*;
#(
    parameter int MAX_ROWS = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        setup,
    input logic                        setup_done,
    input logic                        final_flush,
    input logic                        skip,
    input logic [LANE_GROUPS-1:0]      rmw_rd,
    input logic [LANE_GROUPS-1:0]      rmw_wr,
    input logic                        rmw_done,
    input logic [   MAX_ROWS-1:0][1:0] row_pushes
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  int   outstanding;
  int   pushed;
  int   written;
  logic stream_state;
  logic streaming;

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
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + pushed - written;
    end
  end

  // Input part streaming, from the end of its set-up to its final flush or done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_state <= 1'b0;
    end else if (setup && (skip || setup_done)) begin
      stream_state <= 1'b1;
    end else if (final_flush || rmw_done) begin
      stream_state <= 1'b0;
    end
  end

  assign streaming = stream_state && !final_flush && !rmw_done;

  // verilog_format: off

  // Every flush reaches its bank before the buffer is handed on
  a_no_flush_lost  : assert property (rmw_done |-> outstanding == 0 && pushed == 0);
  a_flush_count    : assert property (outstanding >= 0);
  a_skip_no_write  : assert property (skip && streaming |-> rmw_rd == '0 && rmw_wr == '0);

  // verilog_format: on

endmodule
