// =============================================================================
// alm_tp_butterfly.sv : pipelined radix-2/3/4/5 deprecoder butterfly
// =============================================================================

module alm_tp_butterfly
  import alm_tp_pkg::*;
  import alm_tp_table_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  tp_radix_t                    in_radix,
    input  tp_dim_t                      in_dim,
    input  logic      [             1:0] in_shift,
    input  logic      [    TP_EXP_W-1:0] in_step,
    input  tp_point_t [TP_RADIX_MAX-1:0] in_point,
    output logic                         out_valid,
    output tp_point_t [TP_RADIX_MAX-1:0] out_point,
    output logic                         out_sat
);

  // ---------------------------------------------------------------------------
  // Widths and kernel constants
  // ---------------------------------------------------------------------------

  localparam int Stages = 6;
  localparam int Lanes = TP_RADIX_MAX;
  localparam int Frac = 14;
  localparam int PreW = TP_W + 1;
  localparam int BaseW = TP_W + 3;

  // Every kernel constant is below 2^14 in magnitude, so a sum of two
  // constant products fits PreW + 15 bits and a kernel sum with its rounding
  // constant stays below 2^34. The widths are cut to that because the carry
  // chains of stages 2 and 3 set the clock.
  localparam int ProductW = PreW + Frac + 1;
  localparam int AccW = BaseW + Frac + 1;
  localparam int TwiddleW = TP_W + TP_TW_W;
  localparam int RotateW = TwiddleW + 2;
  localparam int HalfW = TP_TW_W / 2;
  localparam int PartW = TP_W + HalfW + 2;

  localparam tp_twiddle_t Third = tp_twiddle_729(9'd243);
  localparam tp_twiddle_t Fifth = tp_twiddle_125(6'd25);
  localparam tp_twiddle_t TwoFifths = tp_twiddle_125(6'd50);

  localparam logic signed [TP_W-1:0] PointMax = {1'b0, {(TP_W - 1) {1'b1}}};
  localparam logic signed [TP_W-1:0] PointMin = {1'b1, {(TP_W - 1) {1'b0}}};

  typedef struct packed {
    logic signed [PreW-1:0] re;
    logic signed [PreW-1:0] im;
  } pre_t;

  typedef struct packed {
    logic signed [BaseW-1:0] re;
    logic signed [BaseW-1:0] im;
  } base_t;

  typedef struct packed {
    logic signed [ProductW-1:0] re;
    logic signed [ProductW-1:0] im;
  } product_t;

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } acc_t;

  // A twiddle product in two parts, by the twiddle's signed upper half and by
  // its unsigned lower half
  typedef struct packed {
    logic signed [PartW-1:0] high;
    logic signed [PartW-1:0] low;
  } part_t;

  typedef struct packed {
    part_t re_re;
    part_t im_im;
    part_t re_im;
    part_t im_re;
  } rotate_t;

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------

  function automatic pre_t pre_add(tp_point_t a, tp_point_t b);
    return '{re: PreW'(a.re) + PreW'(b.re), im: PreW'(a.im) + PreW'(b.im)};
  endfunction

  function automatic pre_t pre_sub(tp_point_t a, tp_point_t b);
    return '{re: PreW'(a.re) - PreW'(b.re), im: PreW'(a.im) - PreW'(b.im)};
  endfunction

  function automatic logic signed [ProductW-1:0] scale(logic signed [PreW-1:0] value,
                                                       logic signed [TP_TW_W-1:0] factor);
    return ProductW'(value) * ProductW'(factor);
  endfunction

  function automatic product_t times(pre_t x, logic signed [TP_TW_W-1:0] a);
    return '{re: scale(x.re, a), im: scale(x.im, a)};
  endfunction

  function automatic logic signed [TP_W-1:0] saturate(logic signed [AccW-Frac-1:0] value,
                                                      output logic clipped);
    logic signed [TP_W-1:0] limited;
    limited = TP_W'(value);
    clipped = 1'b0;
    if (value > (AccW - Frac)'(PointMax)) begin
      limited = PointMax;
      clipped = 1'b1;
    end else if (value < (AccW - Frac)'(PointMin)) begin
      limited = PointMin;
      clipped = 1'b1;
    end
    return limited;
  endfunction

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------

  if (TP_BFLY_LATENCY != Stages) begin : g_latency_check
    $error(
        "alm_tp_butterfly: the datapath has %0d stages, TP_BFLY_LATENCY is %0d",
        Stages,
        TP_BFLY_LATENCY
    );
  end

  logic [TP_BFLY_LATENCY-1:0] valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[TP_BFLY_LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid[TP_BFLY_LATENCY-1];

  // ---------------------------------------------------------------------------
  // Stage 1: input pairs and twiddle exponents
  // ---------------------------------------------------------------------------

  logic                     radix_2;
  tp_point_t                pair_ab;
  tp_point_t                pair_p;
  logic      [  TP_EXP_W:0] table_size;
  logic      [  TP_EXP_W:0] double_step;
  logic      [TP_EXP_W-1:0] exponent_2;
  logic      [  TP_EXP_W:0] triple_step;
  logic      [  TP_EXP_W:0] quadruple_step;

  tp_radix_t                s1_radix;
  logic      [         1:0] s1_shift;
  tp_dim_t                  s1_dim;
  tp_point_t                s1_u0;
  pre_t                     s1_ab_sum;
  pre_t                     s1_ab_diff;
  pre_t                     s1_p_sum;
  pre_t                     s1_p_diff;
  pre_t                     s1_q_sum;
  pre_t                     s1_q_diff;
  logic      [TP_EXP_W-1:0] s1_exponent    [1:Lanes-1];

  assign radix_2 = in_radix == TP_RADIX_2;

  // Input pairs: u0 with u1 or u2, and u1 with u2, u3 or u4
  assign pair_ab = radix_2 ? in_point[1] : in_point[2];
  always_comb begin
    unique case (in_radix)
      TP_RADIX_4: pair_p = in_point[3];
      TP_RADIX_5: pair_p = in_point[4];
      default:    pair_p = in_point[2];
    endcase
  end

  // (q * step) mod N by doubling and adding, each reduced by one subtraction
  always_comb begin
    unique case (in_dim)
      TP_DIM_2: table_size = (TP_EXP_W + 1)'(729);
      TP_DIM_3: table_size = (TP_EXP_W + 1)'(125);
      default:  table_size = (TP_EXP_W + 1)'(1024);
    endcase
    double_step = {in_step, 1'b0};
    if (double_step >= table_size) begin
      double_step = double_step - table_size;
    end
    exponent_2  = double_step[TP_EXP_W-1:0];
    triple_step = (TP_EXP_W + 1)'(exponent_2) + (TP_EXP_W + 1)'(in_step);
    if (triple_step >= table_size) begin
      triple_step = triple_step - table_size;
    end
    quadruple_step = {exponent_2, 1'b0};
    if (quadruple_step >= table_size) begin
      quadruple_step = quadruple_step - table_size;
    end
  end

  always_ff @(posedge clk) begin
    s1_radix       <= in_radix;
    s1_shift       <= in_shift;
    s1_dim         <= in_dim;
    s1_u0          <= in_point[0];
    s1_ab_sum      <= pre_add(in_point[0], pair_ab);
    s1_ab_diff     <= pre_sub(in_point[0], pair_ab);
    s1_p_sum       <= pre_add(in_point[1], pair_p);
    s1_p_diff      <= pre_sub(in_point[1], pair_p);
    s1_q_sum       <= pre_add(in_point[2], in_point[3]);
    s1_q_diff      <= pre_sub(in_point[2], in_point[3]);
    s1_exponent[1] <= in_step;
    s1_exponent[2] <= exponent_2;
    s1_exponent[3] <= triple_step[TP_EXP_W-1:0];
    s1_exponent[4] <= quadruple_step[TP_EXP_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Twiddle ROMs: T_125 in every lane, T_1024 up to lane 3, T_729 up to lane 2
  // ---------------------------------------------------------------------------

  tp_twiddle_t twiddle[1:Lanes-1];

  for (genvar lane = 1; lane < Lanes; lane++) begin : g_twiddle
    alm_tp_twiddle #(
        .HOLDS_1024(lane <= 3),
        .HOLDS_729 (lane <= 2)
    ) u_twiddle (
        .clk        (clk),
        .in_dim     (s1_dim),
        .in_exponent(s1_exponent[lane]),
        .out_twiddle(twiddle[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage 2: integer sums and constant products
  // ---------------------------------------------------------------------------

  // Radix 5 lane q adds real_k + j imag_k (lanes 1, 2) or real_k - j imag_k
  // (lanes 3, 4), with k = 1 for lanes 1 and 4 and k = 2 for lanes 2 and 3.
  // The radix is chosen in stage 3, which has the slack for it.
  tp_radix_t       s2_radix;
  logic      [1:0] s2_shift;
  base_t           s2_base          [Lanes];
  product_t        s2_p_fifth;
  product_t        s2_p_two_fifths;
  product_t        s2_q_fifth;
  product_t        s2_q_two_fifths;
  product_t        s2_pd_fifth;
  product_t        s2_pd_two_fifths;
  product_t        s2_qd_fifth;
  product_t        s2_qd_two_fifths;
  product_t        s2_third_real;
  product_t        s2_third_imag;

  function automatic base_t widen(pre_t value);
    return '{re: BaseW'(value.re), im: BaseW'(value.im)};
  endfunction

  function automatic base_t widen_point(tp_point_t value);
    return '{re: BaseW'(value.re), im: BaseW'(value.im)};
  endfunction

  // a + j b and a - j b
  function automatic base_t plus_j(pre_t a, pre_t b);
    return '{re: BaseW'(a.re) - BaseW'(b.im), im: BaseW'(a.im) + BaseW'(b.re)};
  endfunction

  function automatic base_t minus_j(pre_t a, pre_t b);
    return '{re: BaseW'(a.re) + BaseW'(b.im), im: BaseW'(a.im) - BaseW'(b.re)};
  endfunction

  always_ff @(posedge clk) begin
    s2_radix <= s1_radix;
    s2_shift <= s1_shift;

    unique case (s1_radix)
      TP_RADIX_2: begin
        s2_base[0] <= widen(s1_ab_sum);
        s2_base[1] <= widen(s1_ab_diff);
        s2_base[2] <= '0;
        s2_base[3] <= '0;
        s2_base[4] <= '0;
      end
      TP_RADIX_4: begin
        s2_base[0] <= '{
            re: BaseW'(s1_ab_sum.re) + BaseW'(s1_p_sum.re),
            im: BaseW'(s1_ab_sum.im) + BaseW'(s1_p_sum.im)
        };
        s2_base[1] <= plus_j(s1_ab_diff, s1_p_diff);
        s2_base[2] <= '{
            re: BaseW'(s1_ab_sum.re) - BaseW'(s1_p_sum.re),
            im: BaseW'(s1_ab_sum.im) - BaseW'(s1_p_sum.im)
        };
        s2_base[3] <= minus_j(s1_ab_diff, s1_p_diff);
        s2_base[4] <= '0;
      end
      TP_RADIX_3: begin
        s2_base[0] <= '{
            re: BaseW'(s1_u0.re) + BaseW'(s1_p_sum.re),
            im: BaseW'(s1_u0.im) + BaseW'(s1_p_sum.im)
        };
        s2_base[1] <= widen_point(s1_u0);
        s2_base[2] <= widen_point(s1_u0);
        s2_base[3] <= '0;
        s2_base[4] <= '0;
      end
      default: begin
        s2_base[0] <= '{
            re: BaseW'(s1_u0.re) + BaseW'(s1_p_sum.re) + BaseW'(s1_q_sum.re),
            im: BaseW'(s1_u0.im) + BaseW'(s1_p_sum.im) + BaseW'(s1_q_sum.im)
        };
        s2_base[1] <= widen_point(s1_u0);
        s2_base[2] <= widen_point(s1_u0);
        s2_base[3] <= widen_point(s1_u0);
        s2_base[4] <= widen_point(s1_u0);
      end
    endcase

    s2_p_fifth       <= times(s1_p_sum, Fifth.re);
    s2_p_two_fifths  <= times(s1_p_sum, TwoFifths.re);
    s2_q_fifth       <= times(s1_q_sum, Fifth.re);
    s2_q_two_fifths  <= times(s1_q_sum, TwoFifths.re);
    s2_pd_fifth      <= times(s1_p_diff, Fifth.im);
    s2_pd_two_fifths <= times(s1_p_diff, TwoFifths.im);
    s2_qd_fifth      <= times(s1_q_diff, -Fifth.im);
    s2_qd_two_fifths <= times(s1_q_diff, TwoFifths.im);
    s2_third_real    <= times(s1_p_sum, Third.re);
    s2_third_imag    <= times(s1_p_diff, Third.im);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: exact Q14 kernel sums with the rounding constant of 14 + h
  // ---------------------------------------------------------------------------

  tp_radix_t              s3_radix;
  logic        [     1:0] s3_shift;
  acc_t                   s3_sum   [Lanes];
  acc_t                   rotation [Lanes];
  logic signed [AccW-1:0] rounding;

  assign rounding = AccW'(1) <<< (Frac - 1 + int'(s2_shift));

  function automatic logic signed [AccW-1:0] q14(logic signed [BaseW-1:0] value);
    return AccW'(value) <<< Frac;
  endfunction

  // r + j i and r - j i, with r = r1 + r2 and i = i1 + i2. The two products
  // of each sum are added here and not in stage 2, where a product and the sum
  // of two missed the clock by about 300 ps at the slow corner.
  function automatic acc_t rotate_plus(product_t r1, product_t r2, product_t i1, product_t i2);
    acc_t value;
    value.re = AccW'(r1.re) + AccW'(r2.re) - AccW'(i1.im) - AccW'(i2.im);
    value.im = AccW'(r1.im) + AccW'(r2.im) + AccW'(i1.re) + AccW'(i2.re);
    return value;
  endfunction

  function automatic acc_t rotate_minus(product_t r1, product_t r2, product_t i1, product_t i2);
    acc_t value;
    value.re = AccW'(r1.re) + AccW'(r2.re) + AccW'(i1.im) + AccW'(i2.im);
    value.im = AccW'(r1.im) + AccW'(r2.im) - AccW'(i1.re) - AccW'(i2.re);
    return value;
  endfunction

  always_comb begin
    rotation = '{default: '0};
    unique case (s2_radix)
      TP_RADIX_3: begin
        rotation[1] = rotate_plus(s2_third_real, '0, s2_third_imag, '0);
        rotation[2] = rotate_minus(s2_third_real, '0, s2_third_imag, '0);
      end
      TP_RADIX_5: begin
        rotation[1] = rotate_plus(s2_p_fifth, s2_q_two_fifths, s2_pd_fifth, s2_qd_two_fifths);
        rotation[2] = rotate_plus(s2_p_two_fifths, s2_q_fifth, s2_pd_two_fifths, s2_qd_fifth);
        rotation[3] = rotate_minus(s2_p_two_fifths, s2_q_fifth, s2_pd_two_fifths, s2_qd_fifth);
        rotation[4] = rotate_minus(s2_p_fifth, s2_q_two_fifths, s2_pd_fifth, s2_qd_two_fifths);
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    s3_radix <= s2_radix;
    s3_shift <= s2_shift;
    for (int lane = 0; lane < Lanes; lane++) begin
      s3_sum[lane] <= '{
          re: q14(s2_base[lane].re) + rotation[lane].re + rounding,
          im: q14(s2_base[lane].im) + rotation[lane].im + rounding
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: shift by 14 + h and limit to W bits
  // ---------------------------------------------------------------------------

  logic      [Lanes-1:0] lane_used;
  tp_point_t             s4_value  [Lanes];
  logic      [Lanes-1:0] s4_sat;

  always_comb begin
    unique case (s3_radix)
      TP_RADIX_2: lane_used = 5'b00011;
      TP_RADIX_3: lane_used = 5'b00111;
      TP_RADIX_4: lane_used = 5'b01111;
      default:    lane_used = 5'b11111;
    endcase
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_limit
    logic signed [AccW-Frac-1:0] shifted_re;
    logic signed [AccW-Frac-1:0] shifted_im;
    logic                        clipped_re;
    logic                        clipped_im;
    logic signed [     TP_W-1:0] limited_re;
    logic signed [     TP_W-1:0] limited_im;

    always_comb begin
      shifted_re = (AccW - Frac)'(s3_sum[lane].re >>> (Frac + int'(s3_shift)));
      shifted_im = (AccW - Frac)'(s3_sum[lane].im >>> (Frac + int'(s3_shift)));
      limited_re = saturate(shifted_re, clipped_re);
      limited_im = saturate(shifted_im, clipped_im);
    end

    always_ff @(posedge clk) begin
      if (lane_used[lane]) begin
        s4_value[lane] <= '{re: limited_re, im: limited_im};
        s4_sat[lane]   <= clipped_re || clipped_im;
      end else begin
        s4_value[lane] <= '0;
        s4_sat[lane]   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: twiddle products
  // ---------------------------------------------------------------------------

  tp_point_t s5_value_0;
  rotate_t   s5_rotate  [1:Lanes-1];
  logic      s5_sat;

  always_ff @(posedge clk) begin
    s5_value_0 <= s4_value[0];
    s5_sat     <= |s4_sat;
  end

  // Each product is taken in two parts, which stage 6 adds. The whole
  // product in one stage missed the clock by about 120 ps at the slow corner
  // on its carry chain.
  function automatic part_t split(logic signed [TP_W-1:0] value, logic signed [TP_TW_W-1:0] factor);
    part_t product;
    product.high = PartW'(value) * PartW'(signed'(factor[TP_TW_W-1:HalfW]));
    product.low  = PartW'(value) * PartW'(signed'({1'b0, factor[HalfW-1:0]}));
    return product;
  endfunction

  for (genvar lane = 1; lane < Lanes; lane++) begin : g_rotate
    always_ff @(posedge clk) begin
      s5_rotate[lane].re_re <= split(s4_value[lane].re, twiddle[lane].re);
      s5_rotate[lane].im_im <= split(s4_value[lane].im, twiddle[lane].im);
      s5_rotate[lane].re_im <= split(s4_value[lane].re, twiddle[lane].im);
      s5_rotate[lane].im_re <= split(s4_value[lane].im, twiddle[lane].re);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: rounded sums of products, limited to W bits
  // ---------------------------------------------------------------------------

  // The twiddle of lane 0 is always T_N(0), which leaves the value unchanged
  localparam logic signed [RotateW-1:0] RotateHalf = RotateW'(1) <<< (Frac - 1);

  function automatic logic signed [RotateW-1:0] joined(part_t product);
    return (RotateW'(product.high) <<< HalfW) + RotateW'(product.low);
  endfunction

  logic      [Lanes-1:1] rotate_sat;
  tp_point_t             rotated    [1:Lanes-1];

  for (genvar lane = 1; lane < Lanes; lane++) begin : g_round
    logic signed [  RotateW-1:0] sum_re;
    logic signed [  RotateW-1:0] sum_im;
    logic signed [AccW-Frac-1:0] shifted_re;
    logic signed [AccW-Frac-1:0] shifted_im;
    logic                        clipped_re;
    logic                        clipped_im;

    always_comb begin
      sum_re = joined(s5_rotate[lane].re_re) - joined(s5_rotate[lane].im_im) + RotateHalf;
      sum_im = joined(s5_rotate[lane].re_im) + joined(s5_rotate[lane].im_re) + RotateHalf;
      shifted_re = (AccW - Frac)'(sum_re >>> Frac);
      shifted_im = (AccW - Frac)'(sum_im >>> Frac);
      rotated[lane].re = saturate(shifted_re, clipped_re);
      rotated[lane].im = saturate(shifted_im, clipped_im);
      rotate_sat[lane] = clipped_re || clipped_im;
    end
  end

  always_ff @(posedge clk) begin
    out_point[0] <= s5_value_0;
    for (int lane = 1; lane < Lanes; lane++) begin
      out_point[lane] <= rotated[lane];
    end
    out_sat <= s5_sat || (|rotate_sat);
  end

endmodule
