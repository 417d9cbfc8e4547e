// =============================================================================
// alm_descrambler.sv : Gold-sequence descrambler with jump-ahead
// =============================================================================

module alm_descrambler
  import alm_pkg::*;
  import alm_descrambler_ladder_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
          alm_slot_if.reader       slots,
          alm_slot_rd_if.reader    slot_rd,
          alm_slot_view_if.monitor slot_view,
          alm_stream_if.sink       llr_in,
          alm_stream_if.sink       tag_in,
          alm_stream_if.source     llr_out
);

  // ---------------------------------------------------------------------------
  // Sequence constants
  // ---------------------------------------------------------------------------

  // Three rungs per stage rather than four leave room for the wiring of the
  // XOR trees after layout
  localparam int RungsStage = 3;
  localparam int JumpStages = (SCR_OFFSET_W + RungsStage - 1) / RungsStage;
  localparam int Head = JumpStages;
  localparam int ExtW = LFSR_W + FE_LLRS;
  localparam int OutDepth = 2;
  localparam int OutCountW = $clog2(OutDepth + 1);

  if (OFFSET_RUNGS != SCR_OFFSET_W) begin : g_ladder_width
    $error("ladder table has %0d rungs for a %0d-bit offset", OFFSET_RUNGS, SCR_OFFSET_W);
  end

  // Stage 0 never waits, because the stages outnumber the job slots and each
  // holds a different live job
  if (JumpStages < JOB_SLOTS) begin : g_ladder_depth
    $error("%0d jump stages after the load cannot hold %0d jobs", JumpStages, JOB_SLOTS);
  end

  function automatic lfsr_t apply(lfsr_t columns[LFSR_W], lfsr_t state);
    lfsr_t result;
    result = '0;
    for (int i = 0; i < LFSR_W; i++) begin
      if (state[i]) begin
        result = result ^ columns[i];
      end
    end
    return result;
  endfunction

  // x(n) to x(n + 46), then the window that starts at the beat's count
  function automatic lfsr_t advance(lfsr_t state, logic [FE_CNT_W-1:0] count, bit second);
    logic  [ExtW-1:0] extended;
    lfsr_t            result;
    extended[LFSR_W-1:0] = state;
    for (int j = 0; j < FE_LLRS; j++) begin
      extended[LFSR_W+j] = second ? (extended[j+3] ^ extended[j+2] ^ extended[j+1] ^ extended[j])
                                  : (extended[j+3] ^ extended[j]);
    end
    result = state;
    for (int k = 1; k <= FE_LLRS; k++) begin
      if (count == FE_CNT_W'(k)) begin
        result = extended[k+:LFSR_W];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Jump pipeline
  // ---------------------------------------------------------------------------

  // Stage 0 loads the next job from its slot with x2 already moved on by Nc,
  // and each later stage applies RungsStage rungs. A stage holds while the
  // one after it is full, so the pipeline also queues the jumps of jobs that
  // are set up early.

  job_tag_t                                     issue_job;
  logic      [    SLOT_W-1:0]                   issue_slot;
  logic                                         issue_live;
  logic                                         issue_rejected;
  logic                                         issue;
  logic                                         restart;
  logic      [  JumpStages:0]                   stage_valid;
  logic      [  JumpStages:1]                   stage_open;
  job_tag_t  [  JumpStages:0]                   stage_job;
  logic      [JumpStages-1:0][SCR_OFFSET_W-1:0] stage_offset;
  lfsr_t     [  JumpStages:1]                   stage_x1;
  lfsr_t     [  JumpStages:0]                   stage_x2;
  lfsr_t                                        c_init;
  llr_beat_t                                    in_beat;
  logic                                         at_start;
  logic                                         start_take;
  logic                                         head_ready;

  assign issue_slot     = tag_slot(issue_job);
  assign slot_rd.slot   = issue_slot;
  assign issue_live     = tag_live(issue_job, slots.ready, slots.lap);
  assign issue_rejected = slot_rd.fields.param_err || slot_rd.fields.no_record;
  assign issue          = issue_live && !issue_rejected && !restart;
  assign c_init         = {slot_rd.fields.rnti, 5'd0, slot_rd.fields.n_id};

  // A rejected tag sends no beats and is passed over. When the first beat of
  // a job waits with nothing in the pipeline, the walk moves straight to that
  // job's tag, because every tag before it must have been rejected.
  assign restart        = at_start && llr_in.valid && !(|stage_valid) && (issue_job != in_beat.job);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_job <= '0;
    end else if (restart) begin
      issue_job <= in_beat.job;
    end else if (issue_live) begin
      issue_job <= tag_next(issue_job);
    end
  end

  // Stage occupancy
  always_comb begin
    stage_open[Head] = !stage_valid[Head] || start_take;
    for (int s = Head - 1; s >= 1; s--) begin
      stage_open[s] = !stage_valid[s] || stage_open[s+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid[0] <= issue;
      for (int s = 1; s <= Head; s++) begin
        if (stage_open[s]) begin
          stage_valid[s] <= stage_valid[s-1];
        end
      end
    end
  end

  // Load
  always_ff @(posedge clk) begin
    if (issue) begin
      stage_job[0]    <= issue_job;
      stage_offset[0] <= slot_rd.fields.scr_offset;
      stage_x2[0]     <= apply(X2_START, c_init);
    end
  end

  // Ladder
  for (genvar s = 1; s <= JumpStages; s++) begin : g_stage
    lfsr_t from_x1;
    lfsr_t rung_x1;
    lfsr_t rung_x2;

    // x1 starts the same for every job
    if (s == 1) begin : g_first
      assign from_x1 = X1_START;
    end else begin : g_next
      assign from_x1 = stage_x1[s-1];
    end

    always_comb begin
      rung_x1 = from_x1;
      rung_x2 = stage_x2[s-1];
      for (int r = (s - 1) * RungsStage; r < s * RungsStage && r < OFFSET_RUNGS; r++) begin
        if (stage_offset[s-1][r]) begin
          rung_x1 = apply(X1_RUNG[r], rung_x1);
          rung_x2 = apply(X2_RUNG[r], rung_x2);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[s-1] && stage_open[s]) begin
        stage_job[s] <= stage_job[s-1];
        stage_x1[s]  <= rung_x1;
        stage_x2[s]  <= rung_x2;
      end
    end

    if (s < JumpStages) begin : g_offset
      always_ff @(posedge clk) begin
        if (stage_valid[s-1] && stage_open[s]) begin
          stage_offset[s] <= stage_offset[s-1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------

  llr_beat_t                     beat;
  llr_tag_beat_t                 out_beat;
  uci_tag_t                      in_tag;
  logic                          out_ready;
  logic                          pair_open;
  logic                          take;
  lfsr_t                         x1;
  lfsr_t                         x2;
  lfsr_t                         x1_now;
  lfsr_t                         x2_now;
  logic          [  FE_LLRS-1:0] flip;
  logic          [  FE_LLRS-1:0] lane_flip;
  logic          [  FE_LLRS-1:0] lane_zero;
  logic          [OutCountW-1:0] out_count;

  // A beat and its tag are taken together
  assign in_beat      = llr_in.data;
  assign in_tag       = tag_in.data;
  assign head_ready   = stage_valid[Head] && (stage_job[Head] == in_beat.job);
  assign pair_open    = out_ready && (!at_start || head_ready) && rst_n;
  assign llr_in.ready = pair_open && tag_in.valid;
  assign tag_in.ready = pair_open && llr_in.valid;
  assign take         = llr_in.valid && llr_in.ready;
  assign start_take   = take && at_start;

  assign x1_now       = at_start ? stage_x1[Head] : x1;
  assign x2_now       = at_start ? stage_x2[Head] : x2;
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

  // ---------------------------------------------------------------------------
  // Placeholders
  // ---------------------------------------------------------------------------

  // Every beat starts on a symbol, so lane n holds LLR n mod Qm of its symbol.
  // A y lane takes the sequence bit of the lane before it, and x lanes go to
  // zero. A pi/2-BPSK symbol has LLR 0 only, so it never holds a placeholder.
  function automatic int symbol_bit(logic [3:0] qm, int lane);
    case (qm)
      4'd1:    return 0;
      4'd2:    return lane % 2;
      4'd4:    return lane % 4;
      4'd6:    return lane % 6;
      default: return lane % 8;
    endcase
  endfunction

  always_comb begin
    for (int n = 0; n < FE_LLRS; n++) begin
      lane_flip[n] = flip[n];
      lane_zero[n] = (in_tag.kind != UCI_KIND_NONE) && (symbol_bit(in_tag.qm, n) >= 2);
      if ((n > 0) && (in_tag.kind == UCI_KIND_ONE) && (symbol_bit(in_tag.qm, n) == 1)) begin
        lane_flip[n] = flip[(n+FE_LLRS-1)%FE_LLRS];
      end
    end
  end

  // Lanes past the count are left as they came
  always_comb begin
    beat = in_beat;
    for (int n = 0; n < FE_LLRS; n++) begin
      if (FE_CNT_W'(n) < in_beat.count) begin
        if (lane_zero[n]) begin
          beat.llr[n] = '0;
        end else if (lane_flip[n]) begin
          beat.llr[n] = -in_beat.llr[n];
        end
      end
    end
  end

  assign out_beat.tag  = in_tag;
  assign out_beat.beat = beat;

  alm_fifo #(
      .WIDTH       ($bits(llr_tag_beat_t)),
      .DEPTH       (OutDepth),
      .FALL_THROUGH(1'b0)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (out_ready),
      .in_data  (out_beat),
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
