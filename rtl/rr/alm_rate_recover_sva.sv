// =============================================================================
// alm_rate_recover_sva.sv : flush accounting checks for rate recovery
// =============================================================================

module alm_rate_recover_sva
  import alm_pkg::*;
#(
    parameter int MAX_ROWS = 8
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    skip,
    input logic [      BUF_W-1:0]                  buffer,
    input logic [      BUF_W-1:0]                  drain_buffer,
    input logic [LANE_GROUPS-1:0]                  rmw_wr,
    input logic [LANE_GROUPS-1:0][      BUF_W-1:0] rmw_wr_buffer,
    input logic                                    rmw_done,
    input logic [   MAX_ROWS-1:0][           1:0] row_pushes
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  int   outstanding[CB_BUFS];
  int   pushed;
  int   written    [CB_BUFS];
  logic negative;

  always_comb begin
    pushed = 0;
    for (int k = 0; k < MAX_ROWS; k++) begin
      pushed += int'(row_pushes[k]);
    end
    for (int b = 0; b < CB_BUFS; b++) begin
      written[b] = 0;
      for (int g = 0; g < LANE_GROUPS; g++) begin
        if (rmw_wr[g] && rmw_wr_buffer[g] == BUF_W'(b)) begin
          written[b] += 1;
        end
      end
    end
  end

  always_comb begin
    negative = 1'b0;
    for (int b = 0; b < CB_BUFS; b++) begin
      negative |= (outstanding[b] < 0);
    end
  end

  // Flushes made and written, per CB buffer
  always_ff @(posedge clk) begin
    for (int b = 0; b < CB_BUFS; b++) begin
      if (!rst_n) begin
        outstanding[b] <= 0;
      end else begin
        outstanding[b] <= outstanding[b] + ((buffer == BUF_W'(b)) ? pushed : 0) - written[b];
      end
    end
  end

  // verilog_format: off

  // Every flush reaches its bank before the buffer is handed on
  a_no_flush_lost : assert property (rmw_done |-> outstanding[drain_buffer] == 0
                                                  && (buffer != drain_buffer || pushed == 0));
  a_flush_count   : assert property (!negative);

  // A skipped CB makes no flush
  a_skip_no_flush : assert property (pushed != 0 |-> !skip);

  // verilog_format: on

endmodule
