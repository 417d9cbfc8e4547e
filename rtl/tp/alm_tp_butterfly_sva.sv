// =============================================================================
// alm_tp_butterfly_sva.sv : pipeline and input checks for the butterfly
// =============================================================================

module alm_tp_butterfly_sva
  import alm_tp_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            in_valid,
    input tp_radix_t                       in_radix,
    input tp_dim_t                         in_dim,
    input logic      [                1:0] in_shift,
    input logic      [       TP_EXP_W-1:0] in_step,
    input tp_point_t [   TP_RADIX_MAX-1:0] in_point,
    input logic                            out_valid,
    input tp_point_t [   TP_RADIX_MAX-1:0] out_point,
    input logic                            out_sat,
    input logic      [TP_BFLY_LATENCY-1:0] valid
);

  default clocking cb @(posedge clk);
  endclocking

  `include "alm_checker_guard.svh"

  // ---------------------------------------------------------------------------
  // Shadow of the valid pipeline
  // ---------------------------------------------------------------------------

  logic [TP_BFLY_LATENCY-1:0] shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else begin
      shadow <= {shadow[TP_BFLY_LATENCY-2:0], in_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Input rules of the engine
  // ---------------------------------------------------------------------------

  logic                    pair_legal;
  logic [      TP_EXP_W:0] table_size;
  logic [TP_RADIX_MAX-1:0] lane_used;
  logic                    inputs_known;

  always_comb begin
    unique case (in_dim)
      TP_DIM_1: table_size = (TP_EXP_W + 1)'(1024);
      TP_DIM_2: table_size = (TP_EXP_W + 1)'(729);
      default:  table_size = (TP_EXP_W + 1)'(125);
    endcase
    pair_legal = (in_dim == TP_DIM_1 && (in_radix == TP_RADIX_2 || in_radix == TP_RADIX_4))
        || (in_dim == TP_DIM_2 && in_radix == TP_RADIX_3)
        || (in_dim == TP_DIM_3 && in_radix == TP_RADIX_5);
    unique case (in_radix)
      TP_RADIX_2: lane_used = 5'b00011;
      TP_RADIX_3: lane_used = 5'b00111;
      TP_RADIX_4: lane_used = 5'b01111;
      default:    lane_used = 5'b11111;
    endcase
    inputs_known = 1'b1;
    for (int lane = 0; lane < TP_RADIX_MAX; lane++) begin
      if (lane_used[lane] && $isunknown(in_point[lane])) begin
        inputs_known = 1'b0;
      end
    end
  end

  // verilog_format: off

  // Radix 2 and 4 use T_1024, radix 3 T_729 and radix 5 T_125
  a_pair_legal      : assert property (in_valid |-> pair_legal);
  a_step_range      : assert property (in_valid |-> (TP_EXP_W + 1)'(in_step) < table_size);
  a_valid_known     : assert property (!$isunknown(in_valid));
  a_control_known   : assert property (in_valid |-> !$isunknown({in_radix, in_dim, in_shift, in_step}));
  a_points_known    : assert property (in_valid && !$isunknown(in_radix) |-> inputs_known);

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  a_valid_shadow    : assert property (valid == shadow);
  a_latency         : assert property (in_valid |-> ##TP_BFLY_LATENCY out_valid);
  a_no_extra        : assert property (history_clean(TP_BFLY_LATENCY) && out_valid
                                       |-> $past(in_valid, TP_BFLY_LATENCY));
  a_out_valid_known : assert property (!$isunknown(out_valid));
  a_out_known       : assert property (out_valid |-> !$isunknown({out_point, out_sat}));

  // Reset state
  a_reset_idle      : assert property (disable iff (1'b0) clock_low && rst_n === 1'b0 |=> !out_valid);

  // verilog_format: on

endmodule
