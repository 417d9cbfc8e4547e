// =============================================================================
// alm_rr_bank_sva.sv : arbitration and pipeline checks for one bank
// =============================================================================

module alm_rr_bank_sva #(
    parameter int MAX_ROWS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic [MAX_ROWS-1:0] request,
    input logic [MAX_ROWS-1:0] grant,
    input logic                rd,
    input logic                wr
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // verilog_format: off

  // One row at a time, and only a row that asks
  a_grant_onehot  : assert property ($onehot0(grant));
  a_grant_request : assert property ((grant & ~request) == '0);

  // One access per cycle, a write two cycles after its read
  a_one_access    : assert property (!(rd && wr));
  a_write_follows : assert property (history_clean(2) |-> wr == $past(rd, 2));

  // verilog_format: on

endmodule
