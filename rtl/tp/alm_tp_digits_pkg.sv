// =============================================================================
// alm_tp_digits_pkg.sv : deprecoder point positions as digit vectors
// =============================================================================

package alm_tp_digits_pkg;

  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_table_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  // verilog_format: off
  localparam int TP_DIM1_W   = 10;  // N1 up to 1,024, binary
  localparam int TP_DIGITS3  = 6;   // N2 up to 729, base 3
  localparam int TP_DIGITS5  = 3;   // N3 up to 125, base 5
  localparam int TP_N2_W     = 10;
  localparam int TP_N3_W     = 7;
  localparam int TP_MSC_W    = 12;
  localparam int TP_BANK_W   = $clog2(TP_BANKS);
  localparam int TP_GAIN_W   = SCALE_W;
  localparam int TP_FACTOR_W = 17;  // rnd(C * G, 6) stays below 2^17
  localparam int TP_BUF_W    = 2;
  localparam int TP_P_W      = 4;   // N1 = 2^p
  localparam int TP_Q_W      = 3;   // N2 = 3^q
  localparam int TP_S_W      = 2;   // N3 = 5^s
  localparam int TP_C_W      = 16;
  // verilog_format: on

  // Role of a symbol buffer
  typedef enum logic [2:0] {
    TP_BUF_FREE,
    TP_BUF_INPUT,
    TP_BUF_FULL,
    TP_BUF_TRANSFORM,
    TP_BUF_READY,
    TP_BUF_OUTPUT
  } tp_buffer_state_t;

  typedef logic [TP_DIM1_W-1:0] tp_dim1_t;
  typedef logic [TP_DIGITS3-1:0][1:0] tp_base3_t;
  typedef logic [TP_DIGITS5-1:0][2:0] tp_base5_t;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  function automatic logic [TP_N2_W-1:0] tp_n2_of(logic [TP_Q_W-1:0] q);
    unique case (q)
      3'd0:    return TP_N2_W'(1);
      3'd1:    return TP_N2_W'(3);
      3'd2:    return TP_N2_W'(9);
      3'd3:    return TP_N2_W'(27);
      3'd4:    return TP_N2_W'(81);
      3'd5:    return TP_N2_W'(243);
      default: return TP_N2_W'(729);
    endcase
  endfunction

  function automatic logic [TP_N3_W-1:0] tp_n3_of(logic [TP_S_W-1:0] s);
    unique case (s)
      2'd0:    return TP_N3_W'(1);
      2'd1:    return TP_N3_W'(5);
      2'd2:    return TP_N3_W'(25);
      default: return TP_N3_W'(125);
    endcase
  endfunction

  typedef struct packed {
    logic [TP_P_W-1:0]   p;
    logic [TP_Q_W-1:0]   q;
    logic [TP_S_W-1:0]   s;
    logic [TP_MSC_W-1:0] msc;
    logic [TP_C_W-1:0]   c;
    tp_dim1_t            u1;
    tp_base3_t           u2;
    tp_base5_t           u3;
  } tp_size_fields_t;

  function automatic tp_base3_t tp_base3_of(int value);
    tp_base3_t digits;
    int rest;
    int weight;
    rest = value;
    for (int digit = TP_DIGITS3 - 1; digit >= 0; digit--) begin
      weight = 3 ** digit;
      digits[digit] = 2'd0;
      if (rest >= 2 * weight) begin
        digits[digit] = 2'd2;
        rest = rest - 2 * weight;
      end else if (rest >= weight) begin
        digits[digit] = 2'd1;
        rest = rest - weight;
      end
    end
    return digits;
  endfunction

  function automatic tp_base5_t tp_base5_of(int value);
    tp_base5_t digits;
    int rest;
    int weight;
    rest = value;
    for (int digit = TP_DIGITS5 - 1; digit >= 0; digit--) begin
      weight = 5 ** digit;
      digits[digit] = 3'd0;
      for (int times = 4; times >= 1; times--) begin
        if (digits[digit] == 3'd0 && rest >= times * weight) begin
          digits[digit] = 3'(times);
        end
      end
      rest = rest - int'(digits[digit]) * weight;
    end
    return digits;
  endfunction

  // Fields of a size index. The table is read with constant indices only, so an
  // index past the last size reads zeros rather than past the table's end.
  function automatic tp_size_fields_t tp_size_fields(logic [TP_SIZE_W-1:0] size);
    tp_size_fields_t fields;
    fields = '0;
    for (int index = 0; index < TP_SIZES; index++) begin
      if (size == TP_SIZE_W'(index)) begin
        fields.p   = TP_SIZE_P[index];
        fields.q   = TP_SIZE_Q[index];
        fields.s   = TP_SIZE_S[index];
        fields.msc = TP_SIZE_MSC[index];
        fields.c   = TP_SIZE_C[index];
        fields.u1  = TP_SIZE_U1[index];
        fields.u2  = tp_base3_of(int'(TP_SIZE_U2[index]));
        fields.u3  = tp_base5_of(int'(TP_SIZE_U3[index]));
      end
    end
    return fields;
  endfunction

  // ---------------------------------------------------------------------------
  // Steps modulo N_d
  // ---------------------------------------------------------------------------

  function automatic tp_dim1_t tp_dim1_step(tp_dim1_t value, tp_dim1_t step, logic [TP_P_W-1:0] p);
    tp_dim1_t mask;
    mask = TP_DIM1_W'(((TP_DIM1_W + 1)'(1) << p) - 1'b1);
    return (value + step) & mask;
  endfunction

  // Digits at or above q stay zero, which drops the carry out of 3^q
  function automatic tp_base3_t tp_base3_step(tp_base3_t value, tp_base3_t step,
                                              logic [TP_Q_W-1:0] q);
    tp_base3_t result;
    logic [2:0] sum;
    logic carry;
    carry = 1'b0;
    for (int digit = 0; digit < TP_DIGITS3; digit++) begin
      sum = 3'(value[digit]) + 3'(step[digit]) + 3'(carry);
      carry = (sum >= 3'd3);
      result[digit] = carry ? 2'(sum - 3'd3) : 2'(sum);
      if (TP_Q_W'(digit) >= q) begin
        result[digit] = 2'd0;
      end
    end
    return result;
  endfunction

  function automatic tp_base5_t tp_base5_step(tp_base5_t value, tp_base5_t step,
                                              logic [TP_S_W-1:0] s);
    tp_base5_t result;
    logic [3:0] sum;
    logic carry;
    carry = 1'b0;
    for (int digit = 0; digit < TP_DIGITS5; digit++) begin
      sum = 4'(value[digit]) + 4'(step[digit]) + 4'(carry);
      carry = (sum >= 4'd5);
      result[digit] = carry ? 3'(sum - 4'd5) : 3'(sum);
      if (TP_S_W'(digit) >= s) begin
        result[digit] = 3'd0;
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Digit reversal
  // ---------------------------------------------------------------------------

  // Output k of a dimension sits at the position whose digits, read from the
  // top, are the digits of k from the bottom. In dimension 1 the digits of k
  // are bit pairs from bit 0 with the radix-2 digit on top when p is odd.
  function automatic tp_dim1_t tp_dim1_reverse(tp_dim1_t k, logic [TP_P_W-1:0] p);
    tp_dim1_t position;
    position = '0;
    for (int size = 2; size <= TP_DIM1_W; size++) begin
      if (p == TP_P_W'(size)) begin
        for (int pair = 0; pair < size / 2; pair++) begin
          position[size-2-2*pair+:2] = k[2*pair+:2];
        end
        if (size % 2 == 1) begin
          position[0] = k[size-1];
        end
      end
    end
    return position;
  endfunction

  function automatic tp_base3_t tp_base3_reverse(tp_base3_t k, logic [TP_Q_W-1:0] q);
    tp_base3_t position;
    position = '0;
    for (int size = 1; size <= TP_DIGITS3; size++) begin
      if (q == TP_Q_W'(size)) begin
        for (int digit = 0; digit < size; digit++) begin
          position[digit] = k[size-1-digit];
        end
      end
    end
    return position;
  endfunction

  function automatic tp_base5_t tp_base5_reverse(tp_base5_t k, logic [TP_S_W-1:0] s);
    tp_base5_t position;
    position = '0;
    for (int size = 1; size <= TP_DIGITS5; size++) begin
      if (s == TP_S_W'(size)) begin
        for (int digit = 0; digit < size; digit++) begin
          position[digit] = k[size-1-digit];
        end
      end
    end
    return position;
  endfunction

endpackage
