// =============================================================================
// alm_tb_slot_table.sv : job-slot table written by the testbench
// =============================================================================

// The testbench stands in for job control. Parameter and status words are
// written one slot at a time and the per-slot levels pass straight through.
// The whole table is shown on slot_view, from which the testbench answers the
// read ports of its units. With STATUS = 0 every slot reads a zero status and
// the status write port is ignored, for units that never read it.
module alm_tb_slot_table
  import alm_pkg::*;
#(
    parameter  bit STATUS  = 1'b1,
    localparam int PARAM_W = $bits(job_param_t)
) (
    input  logic                 clk,
    input  logic                 param_we,
    input  logic [   SLOT_W-1:0] param_slot,
    input  logic [  PARAM_W-1:0] param_data,
    input  logic                 status_we,
    input  logic [   SLOT_W-1:0] status_slot,
    input  logic [ STATUS_W-1:0] status_data,
    input  logic [JOB_SLOTS-1:0] ready,
    input  logic [JOB_SLOTS-1:0] lap,
    input  logic [JOB_SLOTS-1:0] abort,
    input  logic [JOB_SLOTS-1:0] wb_done,
    alm_slot_if.owner            slots,
    alm_slot_view_if.owner       slot_view
);

  job_param_t param_table[JOB_SLOTS];

  always_ff @(posedge clk) begin
    if (param_we) begin
      param_table[param_slot] <= job_param_t'(param_data);
    end
  end

  assign slots.ready   = ready;
  assign slots.lap     = lap;
  assign slots.abort   = abort;
  assign slots.wb_done = wb_done;

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_param
    assign slot_view.param[s] = param_table[s];
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  if (STATUS) begin : g_status
    status_t status_table[JOB_SLOTS];

    always_ff @(posedge clk) begin
      if (status_we) begin
        status_table[status_slot] <= status_data;
      end
    end

    for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
      assign slot_view.status[s] = status_table[s];
    end
  end else begin : g_no_status
    for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_slot
      assign slot_view.status[s] = '0;
    end

    logic unused_status;
    assign unused_status = ^{status_we, status_slot, status_data};
  end

endmodule
