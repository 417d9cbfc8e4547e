// =============================================================================
// alm_descrambler.sv : Gold-sequence descrambler with jump-ahead
// =============================================================================

// START_OFFSET moves every job's sequence on by that many bits, LLR n taking
// c(n + START_OFFSET). The block uses 0.
module alm_descrambler
  import alm_pkg::*;
#(
    parameter int START_OFFSET = 0
) (
    input logic                clk,
    input logic                rst_n,
          alm_slot_if.reader   slots,
          alm_stream_if.sink   llr_in,
          alm_stream_if.source llr_out
);

  // ---------------------------------------------------------------------------
  // Sequence constants
  // ---------------------------------------------------------------------------

  localparam int RegW = 31;
  localparam int Nc = 1600;
  localparam int JumpW = $clog2(Nc + START_OFFSET + 1);
  localparam logic [JumpW-1:0] Jump = JumpW'(Nc + START_OFFSET);
  localparam int RungsCycle = 4;
  localparam int LadderRuns = (JumpW + RungsCycle - 1) / RungsCycle;
  localparam int RunW = $clog2(LadderRuns + 1);
  localparam int ExtW = RegW + FE_LLRS;
  localparam int OutDepth = 2;
  localparam int OutCountW = $clog2(OutDepth + 1);

  typedef logic [RegW-1:0] lfsr_t;
  typedef lfsr_t [RegW-1:0] matrix_t;

  // Bit i of a state holds x(n + i). x1 has taps 3 and 0, x2 taps 3, 2, 1, 0.
  function automatic lfsr_t step(lfsr_t state, bit second);
    logic feedback;
    feedback = second ? (state[3] ^ state[2] ^ state[1] ^ state[0]) : (state[3] ^ state[0]);
    return {feedback, state[RegW-1:1]};
  endfunction

  function automatic lfsr_t apply(matrix_t columns, lfsr_t state);
    lfsr_t result;
    result = '0;
    for (int i = 0; i < RegW; i++) begin
      if (state[i]) begin
        result = result ^ columns[i];
      end
    end
    return result;
  endfunction

  typedef matrix_t [JumpW-1:0] ladder_t;

  // Transition matrices raised to 2^r, by repeated squaring
  function automatic ladder_t ladder(bit second);
    ladder_t rungs;
    for (int i = 0; i < RegW; i++) begin
      rungs[0][i] = step(lfsr_t'(1) << i, second);
    end
    for (int r = 1; r < JumpW; r++) begin
      for (int i = 0; i < RegW; i++) begin
        rungs[r][i] = apply(rungs[r-1], rungs[r-1][i]);
      end
    end
    return rungs;
  endfunction

  localparam ladder_t X1Rungs = ladder(1'b0);
  localparam ladder_t X2Rungs = ladder(1'b1);

  // x1 starts from x1(0) = 1 and is the same for every job
  function automatic lfsr_t x1_start();
    lfsr_t state;
    state = lfsr_t'(1);
    for (int r = 0; r < JumpW; r++) begin
      if (Jump[r]) begin
        state = apply(X1Rungs[r], state);
      end
    end
    return state;
  endfunction

  localparam lfsr_t X1Start = x1_start();

  // x(n) to x(n + 46), then the window that starts at the beat's count
  function automatic lfsr_t advance(lfsr_t state, logic [FE_CNT_W-1:0] count, bit second);
    logic  [ExtW-1:0] extended;
    lfsr_t            result;
    extended[RegW-1:0] = state;
    for (int j = 0; j < FE_LLRS; j++) begin
      extended[RegW+j] = second ? (extended[j+3] ^ extended[j+2] ^ extended[j+1] ^ extended[j])
                                : (extended[j+3] ^ extended[j]);
    end
    result = state;
    for (int k = 1; k <= FE_LLRS; k++) begin
      if (count == FE_CNT_W'(k)) begin
        result = extended[k+:RegW];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Jump-ahead of the next job
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    P_WAIT,
    P_LADDER,
    P_HELD
  } prep_state_t;

  prep_state_t              prep_state;
  job_tag_t                 prep_job;
  logic        [  RunW-1:0] prep_run;
  lfsr_t                    prep_x2;
  lfsr_t                    ladder_x2;
  logic        [SLOT_W-1:0] prep_slot;
  logic                     prep_rejected;
  logic                     prep_held;
  logic                     prep_miss;
  llr_beat_t                in_beat;
  logic                     at_start;
  logic                     start_take;

  assign prep_slot     = tag_slot(prep_job);
  assign prep_rejected = slots.param[prep_slot].param_err || slots.param[prep_slot].no_record;

  // The jump is a build constant, so only the rungs of its set bits remain.
  // They are spread over several cycles to keep the XOR depth short.
  always_comb begin
    ladder_x2 = prep_x2;
    for (int r = 0; r < JumpW; r++) begin
      if (Jump[r] && (prep_run == RunW'(r / RungsCycle))) begin
        ladder_x2 = apply(X2Rungs[r], ladder_x2);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_state <= P_WAIT;
      prep_job   <= '0;
      prep_run   <= '0;
    end else begin
      unique case (prep_state)
        P_WAIT: begin
          prep_run <= '0;
          if (slots.live(prep_job)) begin
            if (prep_rejected) begin
              prep_job <= tag_next(prep_job);
            end else begin
              prep_state <= P_LADDER;
            end
          end
        end
        P_LADDER: begin
          prep_run <= prep_run + 1'b1;
          if (prep_run == RunW'(LadderRuns - 1)) begin
            prep_state <= P_HELD;
          end
        end
        P_HELD: begin
          if (start_take) begin
            prep_job   <= tag_next(prep_job);
            prep_state <= P_WAIT;
          end
        end
        default: prep_state <= P_WAIT;
      endcase

      // The walk can still be on a rejected tag when the next job's first beat
      // arrives, or that tag can have retired and its slot been reused. Either
      // way the walk restarts from the tag of the waiting beat.
      if (prep_miss) begin
        prep_job   <= in_beat.job;
        prep_state <= P_WAIT;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prep_state == P_WAIT) begin
      prep_x2 <= {slots.param[prep_slot].rnti, 5'd0, slots.param[prep_slot].n_id};
    end else if (prep_state == P_LADDER) begin
      prep_x2 <= ladder_x2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------

  llr_beat_t                 beat;
  logic                      out_ready;
  logic                      take;
  lfsr_t                     x1;
  lfsr_t                     x2;
  lfsr_t                     x1_now;
  lfsr_t                     x2_now;
  logic      [  FE_LLRS-1:0] flip;
  logic      [OutCountW-1:0] out_count;

  assign in_beat      = llr_in.data;
  assign prep_held    = (prep_state == P_HELD) && (prep_job == in_beat.job);
  assign prep_miss    = at_start && llr_in.valid && (prep_job != in_beat.job);
  assign llr_in.ready = out_ready && (!at_start || prep_held) && rst_n;
  assign take         = llr_in.valid && llr_in.ready;
  assign start_take   = take && at_start;

  assign x1_now       = at_start ? X1Start : x1;
  assign x2_now       = at_start ? prep_x2 : x2;
  assign flip         = x1_now[FE_LLRS-1:0] ^ x2_now[FE_LLRS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_start <= 1'b1;
    end else if (take) begin
      at_start <= in_beat.last;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      x1 <= advance(x1_now, in_beat.count, 1'b0);
      x2 <= advance(x2_now, in_beat.count, 1'b1);
    end
  end

  // Lanes past the count are left as they came
  always_comb begin
    beat = in_beat;
    for (int n = 0; n < FE_LLRS; n++) begin
      if (flip[n] && (FE_CNT_W'(n) < in_beat.count)) begin
        beat.llr[n] = -in_beat.llr[n];
      end
    end
  end

  alm_fifo #(
      .WIDTH       ($bits(llr_beat_t)),
      .DEPTH       (OutDepth),
      .FALL_THROUGH(1'b0)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (out_ready),
      .in_data  (beat),
      .out_valid(llr_out.valid),
      .out_ready(llr_out.ready),
      .out_data (llr_out.data),
      .count    (out_count)
  );

  // Occupancy is not needed, the handshake carries everything
  // verilator lint_off UNUSEDSIGNAL
  logic unused_out_count;
  assign unused_out_count = ^out_count;
  // verilator lint_on UNUSEDSIGNAL

endmodule
