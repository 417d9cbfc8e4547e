// =============================================================================
// alm_crc_power.sv : CRC state transition over Zc zero bits
// =============================================================================

// The matrix maps the CRC register state s (bit i = coefficient of D^i) to
// the state after Zc zero input bits: next[i] = XOR over j of
// matrix[i][j] & s[j]. Column j is D^(j + Zc) mod g(D), so the engine forms
// D^Zc mod g by square-and-multiply on the polynomial, one exponent bit per
// cycle, and then one column per cycle by multiplying by D. CRC16 uses the
// low 16 rows and columns and leaves the rest zero.
module alm_crc_power
  import alm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic        [ZC_W-1:0] zc,
    input  logic        [     1:0] poly,
    output logic                   busy,
    output crc_matrix_t            matrix
);

  // ---------------------------------------------------------------------------
  // Polynomials
  // ---------------------------------------------------------------------------

  // Code 0 selects CRC24B
  localparam logic [1:0] PolyCrc24a = 2'd1;
  localparam logic [1:0] PolyCrc16 = 2'd2;

  localparam logic [23:0] GenCrc24a = 24'h864CFB;
  localparam logic [23:0] GenCrc24b = 24'h800063;
  localparam logic [15:0] GenCrc16 = 16'h1021;

  function automatic logic [23:0] square24(logic [23:0] value, logic [23:0] generator);
    logic [47:0] product;
    product = '0;
    for (int i = 0; i < 24; i++) begin
      product[2*i] = value[i];
    end
    for (int k = 46; k >= 24; k--) begin
      if (product[k]) begin
        product[k-:25] = product[k-:25] ^ {1'b1, generator};
      end
    end
    return product[23:0];
  endfunction

  function automatic logic [15:0] square16(logic [15:0] value, logic [15:0] generator);
    logic [31:0] product;
    product = '0;
    for (int i = 0; i < 16; i++) begin
      product[2*i] = value[i];
    end
    for (int k = 30; k >= 16; k--) begin
      if (product[k]) begin
        product[k-:17] = product[k-:17] ^ {1'b1, generator};
      end
    end
    return product[15:0];
  endfunction

  function automatic logic [23:0] times_d24(logic [23:0] value, logic [23:0] generator);
    return {value[22:0], 1'b0} ^ (value[23] ? generator : '0);
  endfunction

  function automatic logic [15:0] times_d16(logic [15:0] value, logic [15:0] generator);
    return {value[14:0], 1'b0} ^ (value[15] ? generator : '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    POWER_IDLE,
    POWER_EXPONENT,
    POWER_COLUMNS
  } power_state_t;

  power_state_t            state;
  logic         [     1:0] poly_q;
  logic         [ZC_W-1:0] exponent;
  logic         [     4:0] step;
  logic         [    23:0] value;
  logic         [    23:0] squared;
  logic         [    23:0] shifted;
  logic         [    23:0] stepped;

  // Squares of each generator are constant XOR networks
  always_comb begin
    unique case (poly_q)
      PolyCrc24a: squared = square24(value, GenCrc24a);
      PolyCrc16:  squared = {8'd0, square16(value[15:0], GenCrc16)};
      default:    squared = square24(value, GenCrc24b);
    endcase
  end

  function automatic logic [23:0] times_d(logic [1:0] which, logic [23:0] operand);
    unique case (which)
      PolyCrc24a: return times_d24(operand, GenCrc24a);
      PolyCrc16:  return {8'd0, times_d16(operand[15:0], GenCrc16)};
      default:    return times_d24(operand, GenCrc24b);
    endcase
  endfunction

  assign shifted = times_d(poly_q, squared);
  assign stepped = times_d(poly_q, value);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= POWER_IDLE;
    end else begin
      unique case (state)
        POWER_IDLE: if (start) state <= POWER_EXPONENT;
        POWER_EXPONENT: if (step == 5'(ZC_W - 1)) state <= POWER_COLUMNS;
        POWER_COLUMNS: if (step == 5'(CRC_W - 1)) state <= POWER_IDLE;
        default: state <= POWER_IDLE;
      endcase
    end
  end

  assign busy = (state != POWER_IDLE);

  always_ff @(posedge clk) begin
    unique case (state)
      POWER_IDLE: begin
        if (start) begin
          poly_q   <= poly;
          exponent <= zc;
          step     <= '0;
          value    <= 24'd1;
        end
      end

      // Exponent bits from the top
      POWER_EXPONENT: begin
        exponent <= {exponent[ZC_W-2:0], 1'b0};
        value    <= exponent[ZC_W-1] ? shifted : squared;
        step     <= (step == 5'(ZC_W - 1)) ? '0 : step + 1'b1;
      end

      // Column j holds D^(j + Zc) mod g
      POWER_COLUMNS: begin
        for (int i = 0; i < CRC_W; i++) begin
          matrix[i][step] <= (poly_q == PolyCrc16 && step >= 5'd16) ? 1'b0 : value[i];
        end
        value <= stepped;
        step  <= step + 1'b1;
      end

      default: ;
    endcase
  end

endmodule
