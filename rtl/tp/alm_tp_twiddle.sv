// =============================================================================
// alm_tp_twiddle.sv : pipelined twiddle ROM of one butterfly lane
// =============================================================================

module alm_tp_twiddle
  import alm_tp_pkg::*;
  import alm_tp_table_pkg::*;
#(
    parameter bit HOLDS_1024 = 1'b1,
    parameter bit HOLDS_729  = 1'b1
) (
    input  logic                       clk,
    input  tp_dim_t                    in_dim,
    input  logic        [TP_EXP_W-1:0] in_exponent,
    output tp_twiddle_t                out_twiddle
);

  localparam int IndexW = 9;

  // ---------------------------------------------------------------------------
  // Fold onto the stored part of the table
  // ---------------------------------------------------------------------------

  tp_dim_t              fold_dim;
  logic    [IndexW-1:0] fold_index;
  logic    [       1:0] fold_quadrant;
  logic                 fold_conjugate;

  always_ff @(posedge clk) begin
    fold_dim       <= in_dim;
    fold_quadrant  <= in_exponent[9:8];
    fold_conjugate <= 1'b0;
    unique case (in_dim)
      TP_DIM_2: begin
        if (in_exponent < TP_EXP_W'(TP_TW_HALF_729)) begin
          fold_index <= IndexW'(in_exponent);
        end else begin
          fold_index     <= IndexW'(TP_EXP_W'(729) - in_exponent);
          fold_conjugate <= 1'b1;
        end
      end
      TP_DIM_3: begin
        if (in_exponent < TP_EXP_W'(TP_TW_HALF_125)) begin
          fold_index <= IndexW'(in_exponent);
        end else begin
          fold_index     <= IndexW'(TP_EXP_W'(125) - in_exponent);
          fold_conjugate <= 1'b1;
        end
      end
      default: begin
        fold_index <= IndexW'(in_exponent[7:0]);
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Table read
  // ---------------------------------------------------------------------------

  tp_dim_t           read_dim;
  logic        [1:0] read_quadrant;
  logic              read_conjugate;
  tp_twiddle_t       read_value;

  always_ff @(posedge clk) begin
    read_dim       <= fold_dim;
    read_quadrant  <= fold_quadrant;
    read_conjugate <= fold_conjugate;
    read_value     <= '0;
    unique case (fold_dim)
      TP_DIM_2: begin
        if (HOLDS_729) begin
          read_value <= tp_twiddle_729(fold_index);
        end
      end
      TP_DIM_3: begin
        read_value <= tp_twiddle_125(fold_index[5:0]);
      end
      default: begin
        if (HOLDS_1024) begin
          read_value <= tp_twiddle_1024(fold_index[7:0]);
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Unfold: quarter turns of T_1024, conjugates of T_729 and T_125
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    out_twiddle <= read_value;
    if (read_dim == TP_DIM_1) begin
      unique case (read_quadrant)
        2'd1: out_twiddle <= '{re: -read_value.im, im: read_value.re};
        2'd2: out_twiddle <= '{re: -read_value.re, im: -read_value.im};
        2'd3: out_twiddle <= '{re: read_value.im, im: -read_value.re};
        default: out_twiddle <= read_value;
      endcase
    end else if (read_conjugate) begin
      out_twiddle <= '{re: read_value.re, im: -read_value.im};
    end
  end

endmodule
