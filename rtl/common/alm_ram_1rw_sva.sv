// =============================================================================
// alm_ram_1rw_sva.sv : access checks for alm_ram_1rw
// =============================================================================

// The wrapper has no reset, so the checks run only in cycles where ce is
// known to be high.
module alm_ram_1rw_sva #(
    parameter int WORDS = 64,
    parameter int WIDTH = 32,
    localparam int AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                 clk,
    input logic                 ce,
    input logic                 we,
    input logic [AddrWidth-1:0] addr,
    input logic [    WIDTH-1:0] wdata,
    input logic [    WIDTH-1:0] rdata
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

  a_control_known : assert property (clocked && ce === 1'b1 |-> !$isunknown(we) && !$isunknown(addr));
  a_addr_range    : assert property (clocked && ce === 1'b1 |-> {1'b0, addr} < Words);

  // verilog_format: on

endmodule
