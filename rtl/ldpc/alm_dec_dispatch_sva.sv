// =============================================================================
// alm_dec_dispatch_sva.sv : ownership and order checks for alm_dec_dispatch
// =============================================================================

module alm_dec_dispatch_sva
  import alm_pkg::*;
#(
    localparam int OrderCountW = $clog2(ORDER_DEPTH + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    dec_token_valid,
    input logic                                    dec_token_ready,
    input cb_token_t                               dec_token_data,
    input logic                                    dec_req,
    input logic                                    dec_release,
    input logic                                    dec_rsp_valid,
    input logic       [          P-1:0][LLR_W-1:0] dec_rsp_llr,
    input logic       [  DEC_CORES-1:0]            core_valid,
    input logic       [  DEC_CORES-1:0]            core_ready,
    input logic       [  DEC_CORES-1:0]            core_req,
    input logic       [  DEC_CORES-1:0]            core_release,
    input logic       [  DEC_CORES-1:0]            core_rsp_valid,
    input logic       [          P-1:0][LLR_W-1:0] rsp_llr,
    input logic                                    order_valid,
    input logic                                    order_ready,
    input dec_order_t                              order_data,
    input logic       [OrderCountW-1:0]            order_count
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  localparam int ShadowDepth = 16;
  localparam int ShadowW = $clog2(ShadowDepth);

  // ---------------------------------------------------------------------------
  // Shadow of the copy owner and of the order FIFO
  // ---------------------------------------------------------------------------

  logic                     handoff;
  logic       [ CORE_W-1:0] taker;
  logic                     copy_open;
  logic       [ CORE_W-1:0] copy_owner;
  dec_order_t               shadow            [ShadowDepth];
  logic       [ShadowW-1:0] shadow_wr;
  logic       [ShadowW-1:0] shadow_rd;
  int                       shadow_count;

  assign handoff = dec_token_valid && dec_token_ready;

  always_comb begin
    taker = '0;
    for (int c = 0; c < DEC_CORES; c++) begin
      if (core_valid[c] && core_ready[c]) begin
        taker = CORE_W'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_open  <= 1'b0;
      copy_owner <= '0;
    end else if (handoff) begin
      copy_open  <= 1'b1;
      copy_owner <= taker;
    end else if (core_release != '0) begin
      copy_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_wr    <= '0;
      shadow_rd    <= '0;
      shadow_count <= 0;
    end else begin
      if (handoff) begin
        shadow[shadow_wr] <= '{core: taker, job: dec_token_data.job, cb: dec_token_data.cb};
        shadow_wr         <= shadow_wr + 1'b1;
      end
      if (order_valid && order_ready) begin
        shadow_rd <= shadow_rd + 1'b1;
      end
      shadow_count <= shadow_count + int'(handoff) - int'(order_valid && order_ready);
    end
  end

  // verilog_format: off

  // Hand-off to exactly one idle core, the lowest-numbered, when the pool gives
  a_one_core          : assert property ($onehot0(core_valid));
  a_valid_to_idle     : assert property ((core_valid & ~core_ready) == '0);
  a_take_matches      : assert property (handoff == (core_valid != '0));

  for (genvar c = 1; c < DEC_CORES; c++) begin : g_lowest
    a_lowest_idle : assert property (core_valid[c] |-> core_ready[c-1:0] == '0);
  end

  // One buffer copied at a time, by the core that took its token
  a_one_copy          : assert property (handoff |-> !copy_open);
  a_order_never_stalls: assert property (dec_token_valid && !copy_open && core_ready != '0
                                         |-> dec_token_ready);

  for (genvar c = 0; c < DEC_CORES; c++) begin : g_owner
    a_req_by_owner     : assert property (core_req[c] |-> copy_open && copy_owner == CORE_W'(c));
    a_release_by_owner : assert property (core_release[c] |-> copy_open && copy_owner == CORE_W'(c));
    a_rsp_to_owner     : assert property (history_clean(1) && core_rsp_valid[c]
                                          |-> $past(dec_rsp_valid && copy_owner == CORE_W'(c)));
  end

  a_pool_req          : assert property (dec_req == (core_req != '0));
  a_pool_release      : assert property (dec_release == (core_release != '0));
  a_rsp_forwarded     : assert property ($past(rst_n) |-> (core_rsp_valid != '0) == $past(dec_rsp_valid));
  a_rsp_one_core      : assert property ($onehot0(core_rsp_valid));
  a_rsp_data          : assert property (history_clean(1) && core_rsp_valid != '0
                                         |-> rsp_llr == $past(dec_rsp_llr));

  // Order FIFO: never full at a hand-off, entries leave in hand-off order
  a_order_room        : assert property (handoff |-> order_count < OrderCountW'(ORDER_DEPTH));
  a_order_count       : assert property (shadow_count == int'(order_count));
  a_order_entry       : assert property (order_valid && order_ready |-> order_data == shadow[shadow_rd]);
  a_order_stable      : assert property (order_valid && !order_ready |=> order_valid && $stable(order_data));

  // Quiet in reset
  a_reset_quiet       : assert property (disable iff (1'b0) reset_settled
                                         |-> !dec_token_ready && core_valid == '0 && !order_valid
                                             && !dec_req && !dec_release && core_rsp_valid == '0);

  // Cases the benches must reach
  c_token_waits_copy  : cover property (dec_token_valid && copy_open && core_ready != '0);
  c_handoff_skip      : cover property (handoff && dec_token_data.skip);
  c_order_waits       : cover property (order_valid && !order_ready);

  if (DEC_CORES > 1) begin : g_cores_cover
    c_handoff_upper_core : cover property (handoff && taker != '0);
    c_handoff_lowest_of_idle : cover property (handoff && !$onehot(core_ready));
    c_order_deep : cover property (handoff && order_count >= OrderCountW'(4));
  end

  // verilog_format: on

endmodule
