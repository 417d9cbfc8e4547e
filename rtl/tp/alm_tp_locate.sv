// =============================================================================
// alm_tp_locate.sv : symbol buffer bank and address of a point
// =============================================================================

module alm_tp_locate
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
#(
    parameter  type T     = logic,
    localparam int  Dim1W = TP_DIM1_W,
    localparam int  N2W   = TP_N2_W,
    localparam int  N3W   = TP_N3_W,
    localparam int  BankW = TP_BANK_W,
    localparam int  SumW  = 6
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  T                          in_data,
    input  logic      [   TP_P_W-1:0] in_p,
    input  logic      [      N2W-1:0] in_n2,
    input  logic      [      N3W-1:0] in_n3,
    input  tp_dim1_t                  in_b1,
    input  tp_base3_t                 in_b2,
    input  tp_base5_t                 in_b3,
    output logic                      out_valid,
    output T                          out_data,
    output logic      [    BankW-1:0] out_bank,
    output logic      [TP_ADDR_W-1:0] out_addr
);

  // ===========================================================================
  // Digit arithmetic
  // ===========================================================================

  // Dimension 1 digits are bit pairs from the top, so with p odd the pairs
  // start at bit 1 and bit 0 is the radix-2 digit
  function automatic logic [SumW-1:0] dim1_digit_sum(logic [Dim1W-1:0] b1, logic p_odd);
    logic [ SumW-1:0] sum;
    logic [Dim1W-1:0] pairs;
    pairs = p_odd ? (b1 >> 1) : b1;
    sum   = p_odd ? SumW'(b1[0]) : '0;
    for (int pair = 0; pair < Dim1W / 2; pair++) begin
      sum = sum + SumW'(pairs[2*pair+:2]);
    end
    return sum;
  endfunction

  function automatic logic [Dim1W-1:0] low_mask(logic [TP_P_W-1:0] p);
    return Dim1W'(((Dim1W + 1)'(1) << (p - TP_P_W'(2))) - 1'b1);
  endfunction

  function automatic logic [N2W-1:0] base3_value(tp_base3_t digits);
    logic [N2W-1:0] value;
    int weight;
    value  = '0;
    weight = 1;
    for (int digit = 0; digit < TP_DIGITS3; digit++) begin
      value  = value + N2W'(digits[digit]) * N2W'(weight);
      weight = weight * 3;
    end
    return value;
  endfunction

  function automatic logic [N3W-1:0] base5_value(tp_base5_t digits);
    logic [N3W-1:0] value;
    int weight;
    value  = '0;
    weight = 1;
    for (int digit = 0; digit < TP_DIGITS5; digit++) begin
      value  = value + N3W'(digits[digit]) * N3W'(weight);
      weight = weight * 5;
    end
    return value;
  endfunction

  function automatic logic [SumW-1:0] other_digit_sum(tp_base3_t b2, tp_base5_t b3);
    logic [SumW-1:0] sum;
    sum = '0;
    for (int digit = 0; digit < TP_DIGITS3; digit++) begin
      sum = sum + SumW'(b2[digit]);
    end
    for (int digit = 0; digit < TP_DIGITS5; digit++) begin
      sum = sum + SumW'(b3[digit]);
    end
    return sum;
  endfunction

  // The digit sum is below 40
  function automatic logic [BankW-1:0] mod5(logic [SumW-1:0] sum);
    logic [SumW-1:0] rest;
    rest = sum;
    if (rest >= SumW'(20)) rest = rest - SumW'(20);
    if (rest >= SumW'(10)) rest = rest - SumW'(10);
    if (rest >= SumW'(5)) rest = rest - SumW'(5);
    return BankW'(rest);
  endfunction

  // ===========================================================================
  // Stage 1: digits to values
  // ===========================================================================

  logic             stage1_valid;
  T                 stage1_data;
  logic [  N2W-1:0] stage1_n2;
  logic [  N3W-1:0] stage1_n3;
  logic [Dim1W-1:0] stage1_b1_low;
  logic [  N2W-1:0] stage1_b2;
  logic [  N3W-1:0] stage1_b3;
  logic [ SumW-1:0] stage1_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_data   <= in_data;
    stage1_n2     <= in_n2;
    stage1_n3     <= in_n3;
    stage1_b1_low <= in_b1 & low_mask(in_p);
    stage1_b2     <= base3_value(in_b2);
    stage1_b3     <= base5_value(in_b3);
    stage1_sum    <= dim1_digit_sum(in_b1, in_p[0]) + other_digit_sum(in_b2, in_b3);
  end

  // ===========================================================================
  // Stage 2: dimensions 1 and 2, bank
  // ===========================================================================

  logic                 stage2_valid;
  T                     stage2_data;
  logic [      N3W-1:0] stage2_n3;
  logic [      N3W-1:0] stage2_b3;
  logic [TP_ADDR_W-1:0] stage2_line;
  logic [    BankW-1:0] stage2_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage2_data <= stage1_data;
    stage2_n3   <= stage1_n3;
    stage2_b3   <= stage1_b3;
    stage2_line <= TP_ADDR_W'(stage1_b1_low * stage1_n2 + Dim1W'(stage1_b2));
    stage2_bank <= mod5(stage1_sum);
  end

  // ===========================================================================
  // Stage 3: dimension 3
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= stage2_data;
    out_bank <= stage2_bank;
    out_addr <= TP_ADDR_W'(stage2_line * TP_ADDR_W'(stage2_n3) + TP_ADDR_W'(stage2_b3));
  end

endmodule
