// =============================================================================
// alm_tp_output.sv : deprecoder output side, readout, scaling and bypass
// =============================================================================

module alm_tp_output
  import alm_pkg::*;
  import alm_tp_pkg::*;
  import alm_tp_digits_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // bypass
    input  logic                                  bypass_valid,
    input  sym_beat_t                             bypass_data,
    output logic                                  bypass_ready,
    // next transformed symbol
    input  logic                                  ready_ok,
    input  logic                [   TP_BUF_W-1:0] ready_buffer,
    input  job_tag_t                              ready_job,
    input  tp_size_fields_t                       ready_fields,
    input  logic                [    SCALE_W-1:0] ready_scale,
    input  logic                [TP_FACTOR_W-1:0] ready_factor,
    input  logic                                  ready_pad,
    input  logic                                  ready_last,
    input  logic                                  ready_sat,
    output logic                                  out_claim,
    output logic                                  out_release,
    output logic                [   TP_BUF_W-1:0] release_buffer,
    // buffer reads
    output logic                                  read_valid,
    output logic                [   TP_BUF_W-1:0] read_buffer,
    output logic                [  TP_BANK_W-1:0] read_bank,
    output logic                [  TP_ADDR_W-1:0] read_addr,
    input  tp_point_t                             read_data,
    // bypass gate
    input  logic                                  all_free,
    output logic                                  tp_idle,
           alm_stream_if.source                   sym_out,
           alm_flag_if.source                     flag
);

  // ===========================================================================
  // Types and widths
  // ===========================================================================

  // The FIFO takes every sample issued, so its depth covers the read pipeline
  // verilog_format: off
  localparam int FifoDepth  = 16;
  localparam int CountW     = $clog2(FifoDepth + 1);
  localparam int ProductW   = TP_W + TP_FACTOR_W + 1;
  localparam int RoundShift = 14;
  localparam int RoundedW   = ProductW - RoundShift;
  localparam int LowW       = TP_FACTOR_W / 2;
  localparam int HighW      = TP_FACTOR_W - LowW;
  localparam int PartW      = TP_W + HighW + 1;
  // verilog_format: on

  typedef struct packed {
    logic [TP_BUF_W-1:0]    buffer;
    logic                   release_buffer;
    job_tag_t               job;
    logic [SCALE_W-1:0]     scale;
    logic [TP_FACTOR_W-1:0] factor;
    logic                   pad;
    logic                   sat;
    logic                   last;
  } sample_t;

  typedef struct packed {
    job_tag_t            job;
    logic [SAMPLE_W-1:0] sample_i;
    logic [SAMPLE_W-1:0] sample_q;
    logic [SCALE_W-1:0]  scale;
    logic                pad;
    logic                last;
  } out_word_t;

  localparam int OutWordW = $bits(out_word_t);

  // ===========================================================================
  // Symbol readout in order of i
  // ===========================================================================

  typedef struct packed {
    logic [TP_BUF_W-1:0]    buffer;
    job_tag_t               job;
    logic [SCALE_W-1:0]     scale;
    logic [TP_FACTOR_W-1:0] factor;
    logic                   pad;
    logic                   last;
    logic                   sat;
    logic [TP_P_W-1:0]      p;
    logic [TP_Q_W-1:0]      q;
    logic [TP_S_W-1:0]      s;
    logic [TP_N2_W-1:0]     n2;
    logic [TP_N3_W-1:0]     n3;
    logic [TP_MSC_W-1:0]    last_i;
    tp_dim1_t               step_1;
    tp_base3_t              step_2;
    tp_base5_t              step_3;
  } symbol_t;

  logic                     active;
  symbol_t                  claimed;
  symbol_t                  held;
  symbol_t                  symbol;
  logic      [TP_MSC_W-1:0] sample_count;
  tp_dim1_t                 output_1;
  tp_base3_t                output_2;
  tp_base5_t                output_3;
  logic                     issue;
  logic                     issue_end;
  logic      [  CountW-1:0] in_flight;
  logic      [  CountW-1:0] fifo_count;
  logic                     push;
  sample_t                  issued;
  sample_t                  located;


  // C was folded into the factor at the input
  logic                     unused_ready_c;
  assign unused_ready_c = ^ready_fields.c;

  assign claimed.buffer = ready_buffer;
  assign claimed.job    = ready_job;
  assign claimed.scale  = ready_pad ? '0 : ready_scale;
  assign claimed.factor = ready_factor;
  assign claimed.pad    = ready_pad;
  assign claimed.last   = ready_last;
  assign claimed.sat    = ready_sat && !ready_pad;
  assign claimed.p      = ready_fields.p;
  assign claimed.q      = ready_fields.q;
  assign claimed.s      = ready_fields.s;
  assign claimed.n2     = tp_n2_of(ready_fields.q);
  assign claimed.n3     = tp_n3_of(ready_fields.s);
  assign claimed.last_i = ready_fields.msc - 1'b1;
  assign claimed.step_1 = ready_fields.u1;
  assign claimed.step_2 = ready_fields.u2;
  assign claimed.step_3 = ready_fields.u3;

  // A symbol is taken once the last sample of the one before is issued, and
  // its first sample is issued in the cycle it is taken
  assign out_claim      = ready_ok && !active;
  assign symbol         = out_claim ? claimed : held;
  assign issue          = (active || out_claim) && ((in_flight + fifo_count) < CountW'(FifoDepth));
  assign issue_end      = (sample_count == symbol.last_i);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (issue && issue_end) begin
      active <= 1'b0;
    end else if (out_claim) begin
      active <= 1'b1;
    end
  end

  // The held size feeds the locate pipeline at a symbol's first sample, so it
  // is reset for the same reason as the input side's
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (out_claim) begin
      held <= claimed;
    end
  end

  // Output x(i) is point k_d = (i u_d) mod N_d, stepped as digits from zero.
  // The first sample of a symbol is point zero, which is bank 0 and address
  // 0 at any size, so the position and the locate pipeline take the size
  // held for the symbol, even in the cycle that still holds the last one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count <= '0;
      output_1     <= '0;
      output_2     <= '0;
      output_3     <= '0;
    end else if (issue && issue_end) begin
      sample_count <= '0;
      output_1     <= '0;
      output_2     <= '0;
      output_3     <= '0;
    end else if (issue && out_claim) begin
      sample_count <= TP_MSC_W'(1);
      output_1     <= claimed.step_1;
      output_2     <= claimed.step_2;
      output_3     <= claimed.step_3;
    end else if (issue) begin
      sample_count <= sample_count + 1'b1;
      output_1     <= tp_dim1_step(output_1, held.step_1, held.p);
      output_2     <= tp_base3_step(output_2, held.step_2, held.q);
      output_3     <= tp_base5_step(output_3, held.step_3, held.s);
    end
  end

  // Size fields are read from the held symbol only
  logic unused_symbol_size;
  assign unused_symbol_size = ^{symbol.p, symbol.q, symbol.s, symbol.n2, symbol.n3,
                                symbol.step_1, symbol.step_2, symbol.step_3};

  assign issued.buffer = symbol.buffer;
  assign issued.release_buffer = issue_end;
  assign issued.job = symbol.job;
  assign issued.scale = symbol.scale;
  assign issued.factor = symbol.factor;
  assign issued.pad = symbol.pad;
  assign issued.sat = symbol.sat;
  assign issued.last = symbol.last && issue_end;

  alm_tp_locate #(
      .T(sample_t)
  ) u_locate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_data  (issued),
      .in_p     (held.p),
      .in_n2    (held.n2),
      .in_n3    (held.n3),
      .in_b1    (tp_dim1_reverse(output_1, held.p)),
      .in_b2    (tp_base3_reverse(output_2, held.q)),
      .in_b3    (tp_base5_reverse(output_3, held.s)),
      .out_valid(read_valid),
      .out_data (located),
      .out_bank (read_bank),
      .out_addr (read_addr)
  );

  // The buffer is handed back with its last read, which reaches the bank
  // before any write of the next symbol that claims it
  assign read_buffer    = located.buffer;
  assign out_release    = read_valid && located.release_buffer;
  assign release_buffer = located.buffer;

  // ===========================================================================
  // Final multiplication
  // ===========================================================================

  logic    [TP_RD_LATENCY-1:0] wait_valid;
  sample_t [TP_RD_LATENCY-1:0] wait_sample;
  logic                        product_valid;
  sample_t                     product_sample;
  logic                        result_valid;
  sample_t                     result_sample;
  logic    [     SAMPLE_W-1:0] result_i;
  logic    [     SAMPLE_W-1:0] result_q;
  logic                        result_sat;
  logic                        job_sat;

  function automatic logic [SAMPLE_W:0] round_saturate(logic signed [ProductW-1:0] product);
    logic signed [RoundedW-1:0] rounded;
    logic signed [RoundedW-1:0] high;
    logic signed [RoundedW-1:0] low;
    high    = RoundedW'((1 <<< (SAMPLE_W - 1)) - 1);
    low     = -RoundedW'(1 <<< (SAMPLE_W - 1));
    rounded = RoundedW'((product + ProductW'(1 <<< (RoundShift - 1))) >>> RoundShift);
    if (rounded > high) begin
      return {1'b1, SAMPLE_W'(high)};
    end else if (rounded < low) begin
      return {1'b1, SAMPLE_W'(low)};
    end
    return {1'b0, SAMPLE_W'(rounded)};
  endfunction

  // Samples wait for their read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_valid <= '0;
    end else begin
      wait_valid <= {wait_valid[TP_RD_LATENCY-2:0], read_valid};
    end
  end

  // A padded sample takes a zero factor. With the pad gate after the
  // rounding, synthesis moved it in front of the multipliers, where the pad
  // register's load missed the clock at the slow corner.
  logic [TP_FACTOR_W-1:0] wait_factor;

  always_ff @(posedge clk) begin
    wait_sample <= {wait_sample[TP_RD_LATENCY-2:0], located};
    wait_factor <= wait_sample[TP_RD_LATENCY-2].pad ? '0 : wait_sample[TP_RD_LATENCY-2].factor;
  end

  // Each component is multiplied by the factor's two halves, and the rounding
  // stage adds the two parts. The whole product in one stage missed the clock
  // by about 300 ps at the slow corner on its carry chain.
  logic signed [PartW-1:0] part_i_low;
  logic signed [PartW-1:0] part_i_high;
  logic signed [PartW-1:0] part_q_low;
  logic signed [PartW-1:0] part_q_high;

  function automatic logic signed [PartW-1:0] part(logic signed [TP_W-1:0] value,
                                                   logic [HighW-1:0] half);
    return PartW'(value) * PartW'(signed'({1'b0, half}));
  endfunction

  function automatic logic signed [ProductW-1:0] whole(logic signed [PartW-1:0] low,
                                                       logic signed [PartW-1:0] high);
    return (ProductW'(high) <<< LowW) + ProductW'(low);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= wait_valid[TP_RD_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    product_sample <= wait_sample[TP_RD_LATENCY-1];
    part_i_low     <= part(read_data.re, HighW'(wait_factor[LowW-1:0]));
    part_i_high    <= part(read_data.re, wait_factor[TP_FACTOR_W-1:LowW]);
    part_q_low     <= part(read_data.im, HighW'(wait_factor[LowW-1:0]));
    part_q_high    <= part(read_data.im, wait_factor[TP_FACTOR_W-1:LowW]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= product_valid;
    end
  end

  // A padded symbol leaves as zero samples with scale 0 and raises no flag,
  // because its zero factor gives zero products
  always_ff @(posedge clk) begin
    logic [SAMPLE_W:0] limited_i;
    logic [SAMPLE_W:0] limited_q;
    limited_i = round_saturate(whole(part_i_low, part_i_high));
    limited_q = round_saturate(whole(part_q_low, part_q_high));
    result_sample <= product_sample;
    result_i      <= limited_i[SAMPLE_W-1:0];
    result_q      <= limited_q[SAMPLE_W-1:0];
    result_sat    <= limited_i[SAMPLE_W] || limited_q[SAMPLE_W];
  end

  assign push = result_valid;

  // Fields that only the read and the multiplication need
  logic unused_result;
  assign unused_result = ^{result_sample.buffer, result_sample.release_buffer,
                           result_sample.factor};

  // ===========================================================================
  // TP_SAT
  // ===========================================================================

  // The flag is raised as the job's last sample enters the FIFO, which can
  // pass it on in the same cycle, so the flag comes no later than the sample
  logic sample_sat;

  assign sample_sat = job_sat || result_sat || result_sample.sat;
  assign flag.valid = rst_n && push && result_sample.last && sample_sat;
  assign flag.job   = result_sample.job;
  assign flag.flags = status_t'(1) << FLAG_TP_SAT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_sat <= 1'b0;
    end else if (push) begin
      job_sat <= !result_sample.last && sample_sat;
    end
  end

  // ===========================================================================
  // Output FIFO and bypass
  // ===========================================================================

  out_word_t fifo_in;
  out_word_t fifo_out;
  logic      fifo_out_valid;
  logic      fifo_out_ready;
  logic      fifo_in_ready;
  logic      bypass_full;
  sym_beat_t bypass_beat;
  sym_beat_t tp_beat;

  assign fifo_in.job      = result_sample.job;
  assign fifo_in.sample_i = result_i;
  assign fifo_in.sample_q = result_q;
  assign fifo_in.scale    = result_sample.scale;
  assign fifo_in.pad      = result_sample.pad;
  assign fifo_in.last     = result_sample.last;

  alm_fifo #(
      .WIDTH       (OutWordW),
      .DEPTH       (FifoDepth),
      .FALL_THROUGH(1'b1)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // Samples issued and not yet in the FIFO
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CountW'(issue) - CountW'(push);
    end
  end

  // A bypass beat is only taken while no transform-precoded sample is in the
  // unit, so it is always older than the FIFO's samples and leaves first
  assign bypass_ready   = !bypass_full || sym_out.ready;
  assign fifo_out_ready = sym_out.ready && !bypass_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_full <= 1'b0;
    end else if (bypass_valid && bypass_ready) begin
      bypass_full <= 1'b1;
    end else if (sym_out.ready) begin
      bypass_full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass_valid && bypass_ready) begin
      bypass_beat <= bypass_data;
    end
  end

  always_comb begin
    tp_beat             = '0;
    tp_beat.job         = fifo_out.job;
    tp_beat.count       = 2'd1;
    tp_beat.sample_i[0] = fifo_out.sample_i;
    tp_beat.sample_q[0] = fifo_out.sample_q;
    tp_beat.scale[0]    = fifo_out.scale;
    tp_beat.pad         = fifo_out.pad;
    tp_beat.last        = fifo_out.last;
  end

  assign sym_out.valid = rst_n && (bypass_full || fifo_out_valid);
  assign sym_out.data  = bypass_full ? bypass_beat : tp_beat;

  // Credits keep the FIFO from filling, which the checker confirms
  logic unused_fifo_in_ready;
  assign unused_fifo_in_ready = fifo_in_ready;

  // A job without transform precoding passes only once every sample of the
  // transform-precoded jobs ahead of it has left
  assign tp_idle = all_free && !active && (in_flight == '0) && (fifo_count == '0);

endmodule
