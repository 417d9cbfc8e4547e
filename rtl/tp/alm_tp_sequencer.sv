// =============================================================================
// alm_tp_sequencer.sv : deprecoder stage sequencer and digit counters
// =============================================================================

module alm_tp_sequencer
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_table_pkg::*;
#(
    // Idle cycles between the last butterfly of a stage and the first of the
    // next, so that the first read comes a cycle after the last write
    parameter int DRAIN_CYCLES = 11,
    localparam int BankW = $clog2(TP_BANKS),
    localparam int StageW = $clog2(TP_STAGES)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start,
    input  logic      [   TP_SIZE_W-1:0]                start_size,
    input  logic                                        finished,
    output logic                                        busy,
    output logic                                        issue_valid,
    output logic      [   TP_ADDR_W-1:0]                issue_addr,
    output logic      [       BankW-1:0]                issue_bank,
    output logic      [    TP_EXP_W-1:0]                issue_step,
    output logic                                        issue_last,
    output logic      [      StageW-1:0]                stage,
    output tp_radix_t                                   stage_radix,
    output tp_dim_t                                     stage_dim,
    output logic      [             1:0]                stage_shift,
    output logic      [TP_RADIX_MAX-1:0][TP_ADDR_W-1:0] stage_offset
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int DigitW = 3;
  localparam int DrainW = $clog2(DRAIN_CYCLES + 1);
  localparam int MscW = 12;

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_RUN,
    SEQ_DRAIN,
    SEQ_FINISH
  } seq_state_t;

  // One stage: radix, dimension, shift, digit weight in the address, step of
  // the twiddle exponent per j, and the digit masks that steer the counters
  typedef struct packed {
    tp_radix_t            radix;
    tp_dim_t              dim;
    logic [1:0]           shift;
    logic [TP_ADDR_W-1:0] weight;
    logic [TP_EXP_W-1:0]  stride;
    logic [TP_STAGES-1:0] outer;
    logic [TP_STAGES-1:0] inner;
  } stage_param_t;

  typedef struct packed {
    logic [3:0]                p;
    logic [2:0]                q;
    logic [1:0]                s;
    logic [2:0]                stages;
    logic [MscW-1:0]           msc;
    logic [TP_STAGES-1:0][1:0] shift;
    logic [TP_STAGES-1:0][2:0] digit_max;
    logic [TP_STAGES-1:0]      inner;
    logic [TP_EXP_W-1:0]       stride;
  } size_row_t;

  // ===========================================================================
  // Stage rules
  // ===========================================================================

  function automatic logic [TP_EXP_W-1:0] power_of_3(logic [2:0] exponent);
    logic [TP_EXP_W-1:0] value;
    unique case (exponent)
      3'd0:    value = 10'd1;
      3'd1:    value = 10'd3;
      3'd2:    value = 10'd9;
      3'd3:    value = 10'd27;
      3'd4:    value = 10'd81;
      default: value = 10'd243;
    endcase
    return value;
  endfunction

  function automatic logic [TP_EXP_W-1:0] power_of_5(logic [1:0] exponent);
    logic [TP_EXP_W-1:0] value;
    unique case (exponent)
      2'd0:    value = 10'd1;
      2'd1:    value = 10'd5;
      default: value = 10'd25;
    endcase
    return value;
  endfunction

  // 3^k 5^s for the pairs that some size reaches, 1 for the others
  function automatic logic [TP_ADDR_W-1:0] power_of_15(logic [2:0] k, logic [1:0] s);
    logic [TP_ADDR_W-1:0] value;
    unique case ({
      k, s
    })
      {3'd0, 2'd1} : value = 10'd5;
      {3'd0, 2'd2} : value = 10'd25;
      {3'd0, 2'd3} : value = 10'd125;
      {3'd1, 2'd0} : value = 10'd3;
      {3'd1, 2'd1} : value = 10'd15;
      {3'd1, 2'd2} : value = 10'd75;
      {3'd2, 2'd0} : value = 10'd9;
      {3'd2, 2'd1} : value = 10'd45;
      {3'd2, 2'd2} : value = 10'd225;
      {3'd3, 2'd0} : value = 10'd27;
      {3'd3, 2'd1} : value = 10'd135;
      {3'd4, 2'd0} : value = 10'd81;
      {3'd5, 2'd0} : value = 10'd243;
      default:       value = 10'd1;
    endcase
    return value;
  endfunction

  // Largest digit of stage t
  function automatic logic [DigitW-1:0] digit_max_of(logic [3:0] p, logic [2:0] q,
                                                     logic [2:0] stages, logic [StageW-1:0] t);
    logic [StageW-1:0] fours;
    logic [StageW-1:0] first_3;
    logic [StageW-1:0] first_5;
    logic [DigitW-1:0] largest;
    fours   = StageW'(p >> 1);
    first_3 = fours + StageW'(p[0]);
    first_5 = first_3 + q;
    if (t < fours) begin
      largest = 3'd3;
    end else if (t < first_3) begin
      largest = 3'd1;
    end else if (t < first_5) begin
      largest = 3'd2;
    end else if (t < stages) begin
      largest = 3'd4;
    end else begin
      largest = 3'd0;
    end
    return largest;
  endfunction

  // Parameters of stage t >= 1 of the size (p, q, s); stage 0 is set apart
  // because its digit is the one left out of the address
  function automatic stage_param_t stage_param_of(logic [3:0] p, logic [2:0] q, logic [1:0] s,
                                                  logic [2:0] stages, logic [MscW-1:0] msc,
                                                  logic [StageW-1:0] t);
    stage_param_t              param;
    logic         [StageW-1:0] fours;
    logic         [StageW-1:0] first_3;
    logic         [StageW-1:0] first_5;
    logic         [StageW-1:0] last;
    logic         [StageW-1:0] index;
    logic         [       3:0] doubled;
    fours   = StageW'(p >> 1);
    first_3 = fours + StageW'(p[0]);
    first_5 = first_3 + q;
    doubled = {t, 1'b0};
    param   = '0;
    last    = stages - 3'd1;

    if (t < fours) begin
      param.radix  = TP_RADIX_4;
      param.dim    = TP_DIM_1;
      param.weight = TP_ADDR_W'(msc >> (doubled + 4'd2));
      param.stride = TP_EXP_W'(1) << (doubled + 4'd10 - p);
      last         = first_3 - 3'd1;
    end else if (t < first_3) begin
      param.radix  = TP_RADIX_2;
      param.dim    = TP_DIM_1;
      param.weight = TP_ADDR_W'(msc >> p);
      last         = t;
    end else if (t < first_5) begin
      index        = t - first_3;
      param.radix  = TP_RADIX_3;
      param.dim    = TP_DIM_2;
      param.weight = power_of_15(q - 3'd1 - index, s);
      param.stride = power_of_3(3'd6 - q + index);
      last         = first_5 - 3'd1;
    end else begin
      index        = t - first_5;
      param.radix  = TP_RADIX_5;
      param.dim    = TP_DIM_3;
      param.weight = power_of_5(s - 2'd1 - index[1:0]);
      param.stride = power_of_5(2'd3 - s + index[1:0]);
    end

    for (int u = 0; u < TP_STAGES; u++) begin
      param.outer[u] = StageW'(u) < t;
      param.inner[u] = StageW'(u) > t && StageW'(u) <= last;
    end
    return param;
  endfunction

  // Later digits of dimension 1 at stage 0
  function automatic logic [TP_STAGES-1:0] first_inner(logic [3:0] p);
    logic [StageW-1:0] first_3;
    first_3 = StageW'(p >> 1) + StageW'(p[0]);
    for (int u = 0; u < TP_STAGES; u++) begin
      first_inner[u] = u > 0 && StageW'(u) < first_3;
    end
  endfunction

  function automatic logic [1:0] shift_of(logic [TP_STAGES-1:0][1:0] shifts, logic [StageW-1:0] t);
    logic [1:0] shift;
    shift = '0;
    for (int u = 0; u < TP_STAGES; u++) begin
      if (t == StageW'(u)) shift = shifts[u];
    end
    return shift;
  endfunction

  // Table row of a size index, zero past the last size. The fields of stage 0
  // are worked out here from constants, so that start meets only the select.
  function automatic size_row_t size_row_of(logic [TP_SIZE_W-1:0] index);
    size_row_t row;
    row = '0;
    for (int i = 0; i < TP_SIZES; i++) begin
      if (index == TP_SIZE_W'(i)) begin
        row.p      = TP_SIZE_P[i];
        row.q      = TP_SIZE_Q[i];
        row.s      = TP_SIZE_S[i];
        row.stages = TP_SIZE_STAGES[i];
        row.msc    = TP_SIZE_MSC[i];
        row.shift  = TP_SIZE_SHIFT[i];
        row.inner  = first_inner(TP_SIZE_P[i]);
        row.stride = TP_EXP_W'(1) << (4'd10 - TP_SIZE_P[i]);
        for (int u = 0; u < TP_STAGES; u++) begin
          row.digit_max[u] =
              digit_max_of(TP_SIZE_P[i], TP_SIZE_Q[i], TP_SIZE_STAGES[i], StageW'(u));
        end
      end
    end
    return row;
  endfunction

  function automatic logic [BankW-1:0] mod_5(logic [4:0] value);
    logic [4:0] rest;
    rest = value;
    if (rest >= 5'd20) rest = rest - 5'd20;
    if (rest >= 5'd10) rest = rest - 5'd10;
    if (rest >= 5'd5) rest = rest - 5'd5;
    return BankW'(rest);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  seq_state_t                               state;
  logic         [          3:0]             size_p;
  logic         [          2:0]             size_q;
  logic         [          1:0]             size_s;
  logic         [          2:0]             size_stages;
  logic         [     MscW-1:0]             size_msc;
  logic         [TP_STAGES-1:0][       1:0] size_shift;
  logic         [TP_STAGES-1:0][DigitW-1:0] digit_max;
  logic         [TP_STAGES-1:0][DigitW-1:0] digit;
  logic         [TP_ADDR_W-1:0]             addr;
  logic         [ TP_EXP_W-1:0]             step;
  logic         [   DrainW-1:0]             drain_count;
  size_row_t                                start_row;
  stage_param_t                             current;
  stage_param_t                             upcoming;
  logic         [TP_ADDR_W-1:0]             triple;
  logic         [TP_ADDR_W-1:0]             jump;

  // ===========================================================================
  // Digit counters
  // ===========================================================================

  // The digits count as one mixed-radix number with stage 0 on top, skipping
  // the digit of the current stage, which is the butterfly's lane. Stages past
  // the last have a largest digit of zero, so a carry runs through them.
  logic         [TP_STAGES-1:0]             skip;
  logic         [TP_STAGES-1:0]             at_max;
  logic         [TP_STAGES-1:0]             carry;
  logic         [TP_STAGES-1:0]             bump;
  logic         [TP_STAGES-1:0][DigitW-1:0] digit_next;
  logic                                     stage_last;
  logic                                     symbol_last;
  logic         [TP_ADDR_W-1:0]             addr_next;
  logic         [ TP_EXP_W-1:0]             step_next;
  logic         [          4:0]             digit_sum;
  logic                                     load_next;

  always_comb begin
    for (int u = 0; u < TP_STAGES; u++) begin
      skip[u]   = StageW'(u) == stage;
      at_max[u] = skip[u] || digit[u] == digit_max[u];
    end

    carry[TP_STAGES-1] = 1'b1;
    for (int u = TP_STAGES - 1; u > 0; u--) begin
      carry[u-1] = carry[u] && at_max[u];
    end
    stage_last  = carry[0] && at_max[0];
    symbol_last = stage_last && stage == size_stages - 3'd1;

    for (int u = 0; u < TP_STAGES; u++) begin
      bump[u]       = carry[u] && !at_max[u];
      digit_next[u] = digit[u];
      if (carry[u] && !skip[u]) begin
        digit_next[u] = at_max[u] ? '0 : digit[u] + DigitW'(1);
      end
    end
  end

  // Address: +1 per butterfly, over the lane digit when a more significant
  // digit steps, and back to 0 when the top digit, absent from it, steps
  always_comb begin
    if (bump[0]) begin
      addr_next = '0;
    end else if ((bump & current.outer) != '0) begin
      addr_next = addr + jump + TP_ADDR_W'(1);
    end else begin
      addr_next = addr + TP_ADDR_W'(1);
    end
  end

  // Twiddle step j * N / L: j is formed by the later digits of this dimension
  always_comb begin
    if ((bump & current.outer) != '0) begin
      step_next = '0;
    end else if ((bump & current.inner) != '0) begin
      step_next = step + current.stride;
    end else begin
      step_next = step;
    end
  end

  always_comb begin
    digit_sum = '0;
    for (int u = 0; u < TP_STAGES; u++) begin
      digit_sum = digit_sum + 5'(digit[u]);
    end
  end

  // ===========================================================================
  // Stage control
  // ===========================================================================

  assign load_next = state == SEQ_DRAIN && drain_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= SEQ_IDLE;
      stage       <= '0;
      drain_count <= '0;
      digit       <= '0;
      addr        <= '0;
      step        <= '0;
      issue_valid <= 1'b0;
      issue_last  <= 1'b0;
    end else begin
      issue_valid <= state == SEQ_RUN;
      issue_last  <= state == SEQ_RUN && symbol_last;

      unique case (state)
        SEQ_IDLE: begin
          if (start) begin
            state <= SEQ_RUN;
            stage <= '0;
            digit <= '0;
            addr  <= '0;
            step  <= '0;
          end
        end
        SEQ_RUN: begin
          digit <= digit_next;
          addr  <= addr_next;
          step  <= step_next;
          if (stage_last) begin
            digit <= '0;
            addr  <= '0;
            step  <= '0;
            if (symbol_last) begin
              state <= SEQ_FINISH;
            end else begin
              state       <= SEQ_DRAIN;
              drain_count <= DrainW'(DRAIN_CYCLES - 1);
            end
          end
        end
        SEQ_DRAIN: begin
          drain_count <= drain_count - DrainW'(1);
          if (load_next) begin
            state <= SEQ_RUN;
            stage <= stage + StageW'(1);
          end
        end
        SEQ_FINISH: begin
          if (finished) begin
            state <= SEQ_IDLE;
          end
        end
      endcase
    end
  end

  assign busy = state != SEQ_IDLE;

  // ===========================================================================
  // Size and stage parameters
  // ===========================================================================

  assign start_row = size_row_of(start_size);

  // Stage 0 is always radix 4 on dimension 1, and its digit is absent from the
  // address, so its lanes share one address
  always_ff @(posedge clk) begin
    if (state == SEQ_IDLE && start) begin
      size_p         <= start_row.p;
      size_q         <= start_row.q;
      size_s         <= start_row.s;
      size_stages    <= start_row.stages;
      size_msc       <= start_row.msc;
      size_shift     <= start_row.shift;
      digit_max      <= start_row.digit_max;

      current.radix  <= TP_RADIX_4;
      current.dim    <= TP_DIM_1;
      current.shift  <= start_row.shift[0];
      current.weight <= '0;
      current.stride <= start_row.stride;
      current.outer  <= '0;
      current.inner  <= start_row.inner;
      triple         <= '0;
      jump           <= '0;
    end else if (load_next) begin
      current <= upcoming;
      triple  <= {upcoming.weight[TP_ADDR_W-2:0], 1'b0} + upcoming.weight;
      unique case (upcoming.radix)
        TP_RADIX_2: jump <= upcoming.weight;
        TP_RADIX_3: jump <= {upcoming.weight[TP_ADDR_W-2:0], 1'b0};
        TP_RADIX_4: jump <= {upcoming.weight[TP_ADDR_W-2:0], 1'b0} + upcoming.weight;
        default:    jump <= {upcoming.weight[TP_ADDR_W-3:0], 2'b00};
      endcase
    end
  end

  // The next stage's parameters settle during the current stage
  always_ff @(posedge clk) begin
    upcoming <= stage_param_of(size_p, size_q, size_s, size_stages, size_msc, stage + StageW'(1));
    upcoming.shift <= shift_of(size_shift, stage + StageW'(1));
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  always_ff @(posedge clk) begin
    issue_addr <= addr;
    issue_bank <= mod_5(digit_sum);
    issue_step <= step;
  end

  assign stage_radix = current.radix;
  assign stage_dim   = current.dim;
  assign stage_shift = current.shift;

  always_comb begin
    stage_offset[0] = '0;
    stage_offset[1] = current.weight;
    stage_offset[2] = {current.weight[TP_ADDR_W-2:0], 1'b0};
    stage_offset[3] = triple;
    stage_offset[4] = {current.weight[TP_ADDR_W-3:0], 2'b00};
  end

endmodule
