// =============================================================================
// alm_dec_order_sva.sv : token order from dispatch to unpacker
// =============================================================================

module alm_dec_order_sva
  import alm_pkg::*;
  import alm_out_pkg::*;
#(
    localparam int CountW = $clog2(CORE_ENTRIES + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    // hand-off in the dispatch
    input logic                                   handoff,
    input dec_order_t                             handoff_entry,
    // entries of the per-core queues and the unpacker's take
    input logic       [DEC_CORES-1:0][CountW-1:0] entry_count,
    input logic       [DEC_CORES-1:0]             entry_ready,
    input logic       [DEC_CORES-1:0][       1:0] halves_busy,
    input logic                                   offer,
    input logic                                   take,
    input deseg_cb_t                              taken
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // Each core holds at most two queue entries and one token in decoding
  localparam int TokenBound = 3 * DEC_CORES;
  localparam int TrackDepth = 16;
  localparam int TrackW = $clog2(TrackDepth);

  // ---------------------------------------------------------------------------
  // Tokens handed off and not yet unpacked, in hand-off order
  // ---------------------------------------------------------------------------

  dec_order_t              tracked     [TrackDepth];
  logic       [TrackW-1:0] handed;
  logic       [TrackW-1:0] unpacked;
  logic       [  TrackW:0] in_flight;
  logic       [CORE_W-1:0] oldest_core;

  always_ff @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      handed    <= '0;
      unpacked  <= '0;
      in_flight <= '0;
    end else begin
      if (handoff) begin
        tracked[handed] <= handoff_entry;
        handed          <= handed + 1'b1;
      end
      if (take) begin
        unpacked <= unpacked + 1'b1;
      end
      in_flight <= in_flight + (TrackW + 1)'(handoff) - (TrackW + 1)'(take);
    end
  end

  assign oldest_core = tracked[unpacked].core;

  // ---------------------------------------------------------------------------
  // Order and count
  // ---------------------------------------------------------------------------

  a_take_handed :
  assert property (take |-> in_flight != '0);

  a_take_order :
  assert property (take |-> taken.core == tracked[unpacked].core
                            && taken.job == tracked[unpacked].job
                            && taken.cb == tracked[unpacked].cb);

  a_tokens_held :
  assert property (in_flight <= (TrackW + 1)'(TokenBound));

  // ---------------------------------------------------------------------------
  // Progress of the oldest token
  // ---------------------------------------------------------------------------

  // Until its entry is queued, the oldest token's core is never held up by a
  // full queue or two held halves, because every entry it made earlier
  // belongs to an older token and has already left.
  a_oldest_room :
  assert property (in_flight != '0 && entry_count[oldest_core] == '0
                   |-> entry_ready[oldest_core] && halves_busy[oldest_core] != 2'd2);

  // Once queued, the oldest entry is offered to the unpacker at once
  a_oldest_offer :
  assert property (in_flight != '0 && entry_count[oldest_core] != '0 |-> offer);

endmodule
