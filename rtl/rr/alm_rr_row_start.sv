// =============================================================================
// alm_rr_row_start.sv : interleaver row start positions for one CB
// =============================================================================

module alm_rr_row_start
  import alm_pkg::*;
  import alm_rr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   setup,
    input  logic [            3:0] qm,
    input  logic [      NCB_W-1:0] start_q,
    input  logic [      NCB_W-1:0] row_offset,
    input  logic [      NCB_W-1:0] ncb_free,
    input  logic [      NCB_W-1:0] fill_start,
    input  logic [        K_W-1:0] filler,
    input  logic [       ZC_W-1:0] zc,
    output logic                   done,
    output logic                   load_valid,
    output logic [ROW_INDEX_W-1:0] load_row,
    output pos_t                   load_pos
);

  localparam int QUOTIENT_W = 8;
  localparam int DIVIDE_STAGES = QUOTIENT_W / 2;
  localparam int SETUP_DEPTH = DIVIDE_STAGES + 1;
  localparam int DIVIDEND_W = NCB_W + 1;
  localparam int TRIAL_W = DIVIDEND_W + 2;

  logic [  ROW_INDEX_W:0] gen_count;
  logic [      NCB_W-1:0] gen_q;
  logic [        NCB_W:0] gen_sum;
  logic [            4:0] setup_count;
  logic                   stage_valid   [SETUP_DEPTH];
  logic [ROW_INDEX_W-1:0] stage_row     [SETUP_DEPTH];
  logic [      NCB_W-1:0] stage_q       [SETUP_DEPTH];
  logic [ DIVIDEND_W-1:0] stage_rem     [SETUP_DEPTH];
  logic [ QUOTIENT_W-1:0] stage_quotient[SETUP_DEPTH];
  logic [     ZC_W+1:0] zc_triple;

  assign done = (setup_count == 5'(SETUP_DEPTH) + 5'(qm));

  // Row i starts at (q0 + i * E/Qm) mod ncb_free. The rows are generated one
  // per cycle by repeated addition, mapped past the fillers, and split into
  // word and lane by a restoring division with two quotient bits per stage.
  // Words stay below 66, so the top quotient bit is always clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_count   <= '0;
      setup_count <= '0;
    end else if (setup) begin
      setup_count <= setup_count + 1'b1;
      if (gen_count != (ROW_INDEX_W + 1)'(qm)) begin
        gen_count <= gen_count + 1'b1;
      end
    end else begin
      gen_count   <= '0;
      setup_count <= '0;
    end
  end

  // Both terms reach 25,344 at Zc = 384, so the sum takes one bit more
  assign gen_sum = {1'b0, gen_q} + {1'b0, row_offset};

  always_ff @(posedge clk) begin
    if (start) begin
      gen_q <= start_q;
    end else if (setup) begin
      gen_q <= (gen_sum >= {1'b0, ncb_free}) ? NCB_W'(gen_sum - {1'b0, ncb_free})
                                             : NCB_W'(gen_sum);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SETUP_DEPTH; s++) begin
        stage_valid[s] <= 1'b0;
      end
    end else begin
      stage_valid[0] <= setup && (gen_count != (ROW_INDEX_W + 1)'(qm));
      for (int s = 1; s < SETUP_DEPTH; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end
  end

  // Zc changes at the start of a set-up, a cycle before the first division
  always_ff @(posedge clk) begin
    zc_triple <= (ZC_W + 2)'(zc) + ((ZC_W + 2)'(zc) << 1);
  end

  always_ff @(posedge clk) begin
    // filler-free to circular-buffer position
    stage_row[0] <= gen_count[ROW_INDEX_W-1:0];
    stage_q[0] <= gen_q;
    stage_rem[0]      <= (gen_q < fill_start) ? DIVIDEND_W'(gen_q)
                                              : DIVIDEND_W'(gen_q) + DIVIDEND_W'(filler);
    stage_quotient[0] <= '0;

    // quotient bit pairs, most significant first
    for (int s = 1; s < SETUP_DEPTH; s++) begin
      stage_row[s]      <= stage_row[s-1];
      stage_q[s]        <= stage_q[s-1];
      stage_rem[s]      <= stage_rem[s-1];
      stage_quotient[s] <= stage_quotient[s-1];
      if (TRIAL_W'(stage_rem[s-1]) >= (TRIAL_W'(zc_triple) << (2 * (DIVIDE_STAGES - s)))) begin
        stage_rem[s] <= DIVIDEND_W'(TRIAL_W'(stage_rem[s-1])
                                    - (TRIAL_W'(zc_triple) << (2 * (DIVIDE_STAGES - s))));
        stage_quotient[s][2*(DIVIDE_STAGES-s)+:2] <= 2'd3;
      end else if (TRIAL_W'(stage_rem[s-1]) >= (TRIAL_W'(zc) << (2 * (DIVIDE_STAGES - s) + 1))) begin
        stage_rem[s] <= DIVIDEND_W'(TRIAL_W'(stage_rem[s-1])
                                    - (TRIAL_W'(zc) << (2 * (DIVIDE_STAGES - s) + 1)));
        stage_quotient[s][2*(DIVIDE_STAGES-s)+:2] <= 2'd2;
      end else if (TRIAL_W'(stage_rem[s-1]) >= (TRIAL_W'(zc) << (2 * (DIVIDE_STAGES - s)))) begin
        stage_rem[s] <= DIVIDEND_W'(TRIAL_W'(stage_rem[s-1])
                                    - (TRIAL_W'(zc) << (2 * (DIVIDE_STAGES - s))));
        stage_quotient[s][2*(DIVIDE_STAGES-s)+:2] <= 2'd1;
      end
    end
  end

  assign load_valid    = stage_valid[SETUP_DEPTH-1];
  assign load_row      = stage_row[SETUP_DEPTH-1];
  assign load_pos.q    = stage_q[SETUP_DEPTH-1];
  assign load_pos.word = WORD_W'(stage_quotient[SETUP_DEPTH-1]);
  assign load_pos.lane = ZC_W'(stage_rem[SETUP_DEPTH-1]);

endmodule
