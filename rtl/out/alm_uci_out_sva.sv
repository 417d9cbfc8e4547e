// =============================================================================
// alm_uci_out_sva.sv : checks for the UCI writer
// =============================================================================

module alm_uci_out_sva
  import alm_pkg::*;
#(
    parameter int SEGMENT_BEATS = BURST_BEATS
) (
    input logic            clk,
    input logic            rst_n,
    // write channels
    input logic            aw_valid,
    input logic            aw_ready,
    input logic            w_valid,
    input logic            w_ready,
    input logic            b_valid,
    // input port and intake
    input logic            in_valid,
    input logic            in_ready,
    input logic            beat_take,
    input uci_beat_t       beat,
    input job_tag_t        job_tag,
    input logic            job_live,
    // buffer and issue state
    input logic      [3:0] seg_used,
    input logic            aw_waiting,
    input logic            read_waiting,
    input logic            aw_open,
    input logic            aw_commit,
    input logic            pend_room
);

  // Input cycles that the unit may spend blocked on its own account: every
  // line of the four segments leaving on W, a few cycles per segment to
  // commit and read, and the start of the next job
  localparam int OwnWaitBound = 4 * (SEGMENT_BEATS + 3) + 8;

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ===========================================================================
  // Intake
  // ===========================================================================

  a_beat_job :
  assert property (beat_take |-> beat.job == job_tag);

  // ===========================================================================
  // Progress (the bound under a responsive memory is proven formally)
  // ===========================================================================

  // At most three segments fill at once, so a full buffer always holds a
  // segment on its way to W
  a_full_queued :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                      (&seg_used) |-> aw_waiting || read_waiting || w_valid);

  // A full buffer with a segment queued raises its AW, or drops it, in the
  // same cycle unless the address channel or the response queue holds it
  a_full_raises_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low)
                                      (&seg_used) && aw_waiting && aw_open && pend_room
                                      |-> aw_commit);

  // Blocked input cycles in which the memory side holds nothing up: no AW or
  // W waits for its ready and the response queue has room
  logic                              axi_wait;
  logic [$clog2(OwnWaitBound+2)-1:0] own_wait;

  assign axi_wait = (aw_valid && !aw_ready) || (w_valid && !w_ready) || (!pend_room && !b_valid)
                    || !job_live;

  always_ff @(posedge clk) begin
    if (!rst_n || !in_valid || in_ready) begin
      own_wait <= '0;
    end else if (!axi_wait && (own_wait <= OwnWaitBound)) begin
      own_wait <= own_wait + 1'b1;
    end
  end

  a_own_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !clock_low) own_wait <= OwnWaitBound);

endmodule
