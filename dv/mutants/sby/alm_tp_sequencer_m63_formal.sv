// =============================================================================
// alm_tp_sequencer_m63_formal.sv : outer digit mask of the sequencer, mutant m63
// =============================================================================

// The stage parameters mark the digits outside the current stage's dimension
// in outer, and the sequencer reads outer only in SEQ_RUN, masked by bump. The
// mutant also marks the digit of the stage itself, whose bump is always low
// because that digit is the butterfly's lane and is skipped. The harness keeps
// shadow copies of upcoming and current outer, loaded the way the original
// RTL loads them, and asserts that every masked read equals the original's.
module alm_tp_sequencer_m63_formal
  import alm_pkg::*;
  import alm_tp_pkg::*;
(
    input logic                 clk,
    input logic                 start,
    input logic [TP_SIZE_W-1:0] start_size,
    input logic                 finished
);

  localparam int StageW = $clog2(TP_STAGES);
  localparam logic [1:0] SeqIdle = 2'd0;
  localparam logic [1:0] SeqRun = 2'd1;
  localparam logic [1:0] SeqDrain = 2'd2;

  // ---------------------------------------------------------------------------
  // Reset once at the start
  // ---------------------------------------------------------------------------

  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = !first;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic                                            issue_valid;
  logic      [       TP_ADDR_W-1:0]                issue_addr;
  logic      [$clog2(TP_BANKS)-1:0]                issue_bank;
  logic      [        TP_EXP_W-1:0]                issue_step;
  logic                                            issue_last;
  logic      [          StageW-1:0]                stage;
  tp_radix_t                                       stage_radix;
  tp_dim_t                                         stage_dim;
  logic      [                 1:0]                stage_shift;
  logic      [    TP_RADIX_MAX-1:0][TP_ADDR_W-1:0] stage_offset;
  logic                                            busy;

  alm_tp_sequencer dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .start_size  (start_size),
      .finished    (finished),
      .busy        (busy),
      .issue_valid (issue_valid),
      .issue_addr  (issue_addr),
      .issue_bank  (issue_bank),
      .issue_step  (issue_step),
      .issue_last  (issue_last),
      .stage       (stage),
      .stage_radix (stage_radix),
      .stage_dim   (stage_dim),
      .stage_shift (stage_shift),
      .stage_offset(stage_offset)
  );

  // ---------------------------------------------------------------------------
  // Original outer masks
  // ---------------------------------------------------------------------------

  function automatic logic [TP_STAGES-1:0] below(logic [StageW-1:0] t);
    logic [TP_STAGES-1:0] mask;
    for (int u = 0; u < TP_STAGES; u++) begin
      mask[u] = StageW'(u) < t;
    end
    return mask;
  endfunction

  function automatic logic [TP_STAGES-1:0] widened(logic [TP_STAGES-1:0] mask);
    return {mask[TP_STAGES-2:0], 1'b1};
  endfunction

  logic [TP_STAGES-1:0] upcoming_outer;
  logic [TP_STAGES-1:0] current_outer;
  logic [   StageW-1:0] next_stage;
  logic [          1:0] state;

  assign next_stage = dut.stage + StageW'(1);
  assign state      = dut.state;

  always_ff @(posedge clk) begin
    upcoming_outer <= below(next_stage);
    if ((state == SeqIdle) && start) begin
      current_outer <= '0;
    end else if (dut.load_next) begin
      current_outer <= upcoming_outer;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // verilog_format: off

  a_read       : assert property (@(posedge clk) !rst_n || (state != SeqRun)
                                  || ((dut.bump & dut.current.outer) == (dut.bump & current_outer)));
  a_upcoming   : assert property (@(posedge clk) !rst_n
                                  || (dut.upcoming.outer == widened(upcoming_outer)));
  a_current    : assert property (@(posedge clk) !rst_n || (state == SeqIdle)
                                  || (dut.current.outer == current_outer)
                                  || (dut.current.outer == widened(current_outer)));
  a_own_stage  : assert property (@(posedge clk) !rst_n || (state == SeqIdle)
                                  || (current_outer == below(dut.stage)));
  a_drain_next : assert property (@(posedge clk) !rst_n || (state != SeqDrain)
                                  || (upcoming_outer == below(next_stage)));

  // verilog_format: on

endmodule
