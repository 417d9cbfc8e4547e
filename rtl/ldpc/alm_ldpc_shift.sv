// =============================================================================
// alm_ldpc_shift.sv : cyclic shifter for every lifting size
// =============================================================================

// Lane i of the output takes lane (i + amount) mod zc of the input, and lanes
// at or above zc are zero. Two barrel shifts, one down by amount and one up
// by wrap_amount (zc - amount, from the caller's register), are split over two
// register stages and merged per lane.
module alm_ldpc_shift
  import alm_pkg::*;
  import alm_ldpc_pkg::*;
#(
    parameter int WIDTH = APP_W
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        enable,
    input  logic [ ZC_W-1:0]            zc,
    input  logic [ROT_W-1:0]            amount,
    input  logic [ROT_W-1:0]            wrap_amount,
    input  logic [    P-1:0][WIDTH-1:0] in_data,
    output logic [    P-1:0][WIDTH-1:0] out_data
);

  localparam int LEVELS = ROT_W;
  localparam int COARSE = 4;

  // ---------------------------------------------------------------------------
  // Lane shifts by a constant
  // ---------------------------------------------------------------------------

  function automatic logic [P-1:0][WIDTH-1:0] lanes_down(logic [P-1:0][WIDTH-1:0] data, int lanes);
    logic [P-1:0][WIDTH-1:0] result;
    for (int i = 0; i < P; i++) begin
      result[i] = (i + lanes < P) ? data[(i+lanes)%P] : '0;
    end
    return result;
  endfunction

  function automatic logic [P-1:0][WIDTH-1:0] lanes_up(logic [P-1:0][WIDTH-1:0] data, int lanes);
    logic [P-1:0][WIDTH-1:0] result;
    for (int i = 0; i < P; i++) begin
      result[i] = (i >= lanes) ? data[(i-lanes+P)%P] : '0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: coarse shift levels
  // ---------------------------------------------------------------------------

  logic [P-1:0][WIDTH-1:0] down_coarse;
  logic [P-1:0][WIDTH-1:0] up_coarse;


  for (genvar l = 0; l <= LEVELS - COARSE; l++) begin : g_coarse
    logic [P-1:0][WIDTH-1:0] down;
    logic [P-1:0][WIDTH-1:0] up;
    if (l == 0) begin : g_input
      assign down = in_data;
      assign up   = in_data;
    end else begin : g_level
      localparam int Bit = LEVELS - l;
      assign down = amount[Bit] ? lanes_down(g_coarse[l-1].down, 1 << Bit) : g_coarse[l-1].down;
      assign up   = wrap_amount[Bit] ? lanes_up(g_coarse[l-1].up, 1 << Bit) : g_coarse[l-1].up;
    end
  end

  assign down_coarse = g_coarse[LEVELS-COARSE].down;
  assign up_coarse   = g_coarse[LEVELS-COARSE].up;

  logic [P-1:0][WIDTH-1:0] down_mid;
  logic [P-1:0][WIDTH-1:0] up_mid;
  logic [COARSE-1:0] down_fine;
  logic [COARSE-1:0] up_fine;
  logic [ROT_W-1:0] split_mid;
  logic [ZC_W-1:0] zc_mid;

  always_ff @(posedge clk) begin
    if (enable) begin
      down_mid  <= down_coarse;
      up_mid    <= up_coarse;
      down_fine <= amount[COARSE-1:0];
      up_fine   <= wrap_amount[COARSE-1:0];
      split_mid <= wrap_amount;
      zc_mid    <= zc;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: fine shift levels and lane select
  // ---------------------------------------------------------------------------

  logic [P-1:0][WIDTH-1:0] down_final;
  logic [P-1:0][WIDTH-1:0] up_final;
  logic [P-1:0][WIDTH-1:0] merged;

  for (genvar l = 0; l <= COARSE; l++) begin : g_fine
    logic [P-1:0][WIDTH-1:0] down;
    logic [P-1:0][WIDTH-1:0] up;
    if (l == 0) begin : g_input
      assign down = down_mid;
      assign up   = up_mid;
    end else begin : g_level
      localparam int Bit = COARSE - l;
      assign down = down_fine[Bit] ? lanes_down(g_fine[l-1].down, 1 << Bit) : g_fine[l-1].down;
      assign up   = up_fine[Bit] ? lanes_up(g_fine[l-1].up, 1 << Bit) : g_fine[l-1].up;
    end
  end

  assign down_final = g_fine[COARSE].down;
  assign up_final   = g_fine[COARSE].up;

  // Lanes below zc - amount come from the down shift, the rest wrap around
  for (genvar i = 0; i < P; i++) begin : g_lane
    always_comb begin
      if (ZC_CMP_W'(i) >= ZC_CMP_W'(zc_mid)) begin
        merged[i] = '0;
      end else if (ZC_CMP_W'(i) < ZC_CMP_W'(split_mid)) begin
        merged[i] = down_final[i];
      end else begin
        merged[i] = up_final[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      out_data <= merged;
    end
  end

  logic unused_reset;
  assign unused_reset = rst_n;

endmodule
