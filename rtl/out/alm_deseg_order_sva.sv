// =============================================================================
// alm_deseg_order_sva.sv : checks for the core queues and dispatch order
// =============================================================================

module alm_deseg_order_sva
  import alm_pkg::*;
  import alm_out_pkg::*;
#(
    localparam int CountW = $clog2(CORE_ENTRIES + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    // decisions that take an entry
    input logic       [DEC_CORES-1:0]             entry_valid,
    input logic       [DEC_CORES-1:0]             entry_ready,
    input deseg_cb_t  [DEC_CORES-1:0]             entry,
    input logic       [DEC_CORES-1:0][CountW-1:0] entry_count,
    // dispatch order
    input logic                                   order_valid,
    input logic                                   order_ready,
    input dec_order_t                             order,
    // unpacker
    input logic                                   cb_valid,
    input logic                                   cb_ready,
    input deseg_cb_t                              cb
);

  default clocking cb_clock @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  logic order_fire;
  logic take;

  assign order_fire = order_valid && order_ready;
  assign take       = cb_valid && cb_ready;

  // ===========================================================================
  // Shadow of the popped order entry
  // ===========================================================================

  // At most one order entry waits for its CB. A take retires it, and the
  // next pop may come in the same cycle.
  logic       order_held;
  dec_order_t order_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_held <= 1'b0;
    end else if (order_fire) begin
      order_held <= 1'b1;
    end else if (take) begin
      order_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (order_fire) begin
      order_head <= order;
    end
  end

  // ===========================================================================
  // Shadow queues, one per core
  // ===========================================================================

  typedef struct packed {
    job_tag_t        job;
    logic [CB_W-1:0] cb;
    logic            skip;
  } token_t;

  logic [DEC_CORES-1:0] core_take;

  for (genvar core = 0; core < DEC_CORES; core++) begin : g_core

    // One place more than the queue, so that an overfilled queue shows
    token_t              shadow       [CORE_ENTRIES + 1];
    logic   [CountW-1:0] shadow_count;
    logic                push;

    assign push            = entry_valid[core] && entry_ready[core];
    assign core_take[core] = take && (cb.core == CORE_W'(core));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_count <= '0;
      end else begin
        shadow_count <= shadow_count + CountW'(push) - CountW'(core_take[core]);
      end
    end

    always_ff @(posedge clk) begin
      if (core_take[core]) begin
        for (int index = 0; index < CORE_ENTRIES; index++) begin
          shadow[index] <= shadow[index+1];
        end
      end
      if (push) begin
        shadow[32'(shadow_count)-32'(core_take[core])] <= '{
            job: entry[core].job,
            cb: entry[core].cb,
            skip: entry[core].skip
        };
      end
    end

    // verilog_format: off

    // A done is taken only with a free entry, and every entry is its core's
    a_entry_free     : assert property (entry_valid[core] |-> entry_count[core] < CountW'(CORE_ENTRIES));
    a_entry_core     : assert property (entry_valid[core] |-> entry[core].core == CORE_W'(core));
    a_entry_count    : assert property (entry_count[core] == shadow_count);

    // Per core, entries leave in the order they came
    a_take_queued    : assert property (core_take[core] |-> shadow_count != '0);
    a_take_oldest    : assert property (core_take[core]
                                        |-> (cb.job == shadow[0].job) && (cb.cb == shadow[0].cb)
                                            && (cb.skip == shadow[0].skip));

    // verilog_format: on

  end

  // verilog_format: off

  // ===========================================================================
  // Dispatch order
  // ===========================================================================

  // The unpacker takes exactly the token that the order FIFO named, skipped
  // ones included, and no order entry is dropped before its take
  a_order_core     : assert property (order_valid |-> 32'(order.core) < DEC_CORES);
  a_order_hold     : assert property (order_valid && !order_ready
                                      |=> order_valid && $stable(order));
  a_take_ordered   : assert property (take |-> order_held);
  a_take_matches   : assert property (take |-> (cb.core == order_head.core)
                                               && (cb.job == order_head.job)
                                               && (cb.cb == order_head.cb));
  a_pop_after_take : assert property (order_fire |-> !order_held || take);
  a_cb_hold        : assert property (cb_valid && !cb_ready |=> cb_valid && $stable(cb));
  a_reset_quiet    : assert property (disable iff (1'b0) reset_settled |-> !order_ready);

  // verilog_format: on

endmodule
