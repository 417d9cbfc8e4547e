// =============================================================================
// alm_ram_1r1w_sva.sv : access and collision checks for alm_ram_1r1w
// =============================================================================

// The wrapper has no reset, so the checks run only in cycles where an enable
// is known to be high.
module alm_ram_1r1w_sva #(
    parameter int WORDS = 64,
    parameter int WIDTH = 32,
    localparam int AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                 clk,
    input logic                 re,
    input logic [AddrWidth-1:0] raddr,
    input logic [    WIDTH-1:0] rdata,
    input logic                 we,
    input logic [AddrWidth-1:0] waddr,
    input logic [    WIDTH-1:0] wdata
);

  localparam logic [AddrWidth:0] Words = (AddrWidth + 1)'(WORDS);

  default clocking cb @(posedge clk);
  endclocking

  // The users clear their enables at the first clock edge of their reset, and
  // the simulator may show a rising edge at time zero from the random start
  // state, so the checks begin after one edge that follows a low clock.
  bit clock_low = 1'b0;
  bit clocked   = 1'b0;
  always @(negedge clk) clock_low <= 1'b1;
  always @(posedge clk) if (clock_low) clocked <= 1'b1;

  // verilog_format: off

  a_read_known    : assert property (clocked && re === 1'b1 |-> !$isunknown(raddr));
  a_write_known   : assert property (clocked && we === 1'b1 |-> !$isunknown(waddr));
  a_read_range    : assert property (clocked && re === 1'b1 |-> {1'b0, raddr} < Words);
  a_write_range   : assert property (clocked && we === 1'b1 |-> {1'b0, waddr} < Words);

  // Reading the word being written gives undefined data
  a_no_collision  : assert property (clocked && re === 1'b1 && we === 1'b1 |-> raddr != waddr);

  // verilog_format: on

endmodule
