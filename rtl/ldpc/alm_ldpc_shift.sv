// =============================================================================
// alm_ldpc_shift.sv : cyclic shifter for every lifting size
// =============================================================================

// Lane i of the output takes lane (i + amount) mod zc of the input, and lanes
// at or above zc are zero. Two barrel shifts, one down by amount and one up
// by zc - amount, are split over two register stages and merged per lane.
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

  logic [ROT_W-1:0] wrap_amount;
  logic [P-1:0][WIDTH-1:0] down_level[LEVELS-COARSE+1];
  logic [P-1:0][WIDTH-1:0] up_level[LEVELS-COARSE+1];

  assign wrap_amount   = zc - amount;

  assign down_level[0] = in_data;
  assign up_level[0]   = in_data;

  for (genvar l = 0; l < LEVELS - COARSE; l++) begin : g_coarse
    localparam int Bit = LEVELS - 1 - l;
    assign down_level[l+1] = amount[Bit] ? lanes_down(down_level[l], 1 << Bit) : down_level[l];
    assign up_level[l+1]   = wrap_amount[Bit] ? lanes_up(up_level[l], 1 << Bit) : up_level[l];
  end

  logic [P-1:0][WIDTH-1:0] down_mid;
  logic [P-1:0][WIDTH-1:0] up_mid;
  logic [COARSE-1:0] down_fine;
  logic [COARSE-1:0] up_fine;
  logic [ROT_W-1:0] split_mid;
  logic [ZC_W-1:0] zc_mid;

  always_ff @(posedge clk) begin
    if (enable) begin
      down_mid  <= down_level[LEVELS-COARSE];
      up_mid    <= up_level[LEVELS-COARSE];
      down_fine <= amount[COARSE-1:0];
      up_fine   <= wrap_amount[COARSE-1:0];
      split_mid <= wrap_amount;
      zc_mid    <= zc;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: fine shift levels and lane select
  // ---------------------------------------------------------------------------

  logic [P-1:0][WIDTH-1:0] down_fine_level[COARSE+1];
  logic [P-1:0][WIDTH-1:0] up_fine_level  [COARSE+1];
  logic [P-1:0][WIDTH-1:0] merged;

  assign down_fine_level[0] = down_mid;
  assign up_fine_level[0]   = up_mid;

  for (genvar l = 0; l < COARSE; l++) begin : g_fine
    localparam int Bit = COARSE - 1 - l;
    assign down_fine_level[l+1] = down_fine[Bit] ? lanes_down(
        down_fine_level[l], 1 << Bit
    ) : down_fine_level[l];
    assign up_fine_level[l+1] = up_fine[Bit] ? lanes_up(
        up_fine_level[l], 1 << Bit
    ) : up_fine_level[l];
  end

  // Lanes below zc - amount come from the down shift, the rest wrap around
  for (genvar i = 0; i < P; i++) begin : g_lane
    always_comb begin
      if (ZC_CMP_W'(i) >= ZC_CMP_W'(zc_mid)) begin
        merged[i] = '0;
      end else if (ZC_CMP_W'(i) < ZC_CMP_W'(split_mid)) begin
        merged[i] = down_fine_level[COARSE][i];
      end else begin
        merged[i] = up_fine_level[COARSE][i];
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
