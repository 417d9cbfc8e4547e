// =============================================================================
// alm_harq_table.sv : HARQ context table, classification and fill order
// =============================================================================

module alm_harq_table
  import alm_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // classification at setup, in job order
    input  logic                                 classify_valid,
    input  logic                [     CTX_W-1:0] classify_ctx,
    input  logic                                 classify_new_ctx,
    input  logic                [          15:0] classify_rnti,
    input  logic                                 classify_ndi,
    input  logic                                 classify_bg2,
    input  logic                [      ZC_W-1:0] classify_zc,
    input  logic                [  CB_CNT_W-1:0] classify_c,
    input  logic                [     NCB_W-1:0] classify_ncb,
    input  logic                [     COL_W-1:0] classify_hw,
    input  sb_fmt_t                              classify_sb_fmt,
    input  logic                [SB_SHIFT_W-1:0] classify_sb_shift,
    output logic                                 classify_done,
    output logic                                 classify_retx,
    output logic                                 classify_lost,
    output logic                [     COL_W-1:0] classify_hw_old,
    output logic                [     COL_W-1:0] classify_hw_new,
    // slot view
    input  logic                [ JOB_SLOTS-1:0] slot_pending,
    input  logic                [    SLOT_W-1:0] oldest_slot,
    input  logic                [     CTX_W-1:0] slot_ctx         [JOB_SLOTS],
    input  logic                [ JOB_SLOTS-1:0] slot_retx,
    input  logic                [ JOB_SLOTS-1:0] slot_lost,
    output logic                                 wb_set,
    output logic                [    SLOT_W-1:0] wb_set_slot,
    // HARQ manager
           alm_harq_if.contexts                  harq
);

  // ---------------------------------------------------------------------------
  // Context entries
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [15:0]           rnti;
    logic                  ndi;
    logic                  bg2;
    logic [ZC_W-1:0]       zc;
    logic [CB_CNT_W-1:0]   c;
    logic [NCB_W-1:0]      ncb;
    logic [COL_W-1:0]      hw;
    sb_fmt_t               sb_fmt;
    logic [SB_SHIFT_W-1:0] sb_shift;
  } context_t;

  logic     [HARQ_CTX-1:0] entry_valid;
  context_t                entry       [HARQ_CTX];
  logic     [HARQ_CTX-1:0] readable;
  job_tag_t                last_fill   [HARQ_CTX];

  // Entries and valid bits of 4,096 bits or more belong in a RAM wrapper
  if ($bits(context_t) * HARQ_CTX + HARQ_CTX >= 4096) begin : g_entry_size
    $error("HARQ context array of %0d bits needs a RAM", $bits(context_t) * HARQ_CTX + HARQ_CTX);
  end

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------

  // Stage 1 reads the entry, stage 2 compares and writes it back.
  logic                 classify_stage;
  logic                 stored_valid;
  context_t             stored;
  logic                 request_new_ctx;
  logic     [CTX_W-1:0] request_ctx;
  context_t             request;
  logic                 new_data;
  logic                 mismatch;
  logic     [COL_W-1:0] hw_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      classify_stage <= 1'b0;
      classify_done  <= 1'b0;
    end else begin
      classify_stage <= classify_valid;
      classify_done  <= classify_stage;
    end
  end

  // Stage 1 loads every cycle, because stage 2 alone reads it. A load enable
  // gave each bit a feedback path too short for hold at the fast corner.
  always_ff @(posedge clk) begin
    stored_valid <= entry_valid[classify_ctx];
    stored <= entry[classify_ctx];
    request_ctx <= classify_ctx;
    request_new_ctx <= classify_new_ctx;
    request <= '{
        rnti: classify_rnti,
        ndi: classify_ndi,
        bg2: classify_bg2,
        zc: classify_zc,
        c: classify_c,
        ncb: classify_ncb,
        hw: classify_hw,
        sb_fmt: classify_sb_fmt,
        sb_shift: (classify_sb_fmt == SB_FMT_8) ? '0 : classify_sb_shift
    };
  end

  // The shift is stored as 0 with 8 bits, so that format compares on its own
  assign mismatch = (stored.rnti != request.rnti) || (stored.bg2 != request.bg2)
      || (stored.zc != request.zc) || (stored.c != request.c) || (stored.ncb != request.ncb)
      || (stored.sb_fmt != request.sb_fmt) || (stored.sb_shift != request.sb_shift);
  assign new_data = request_new_ctx || !stored_valid || (stored.ndi != request.ndi) || mismatch;
  assign hw_max = (stored.hw > request.hw) ? stored.hw : request.hw;

  always_ff @(posedge clk) begin
    if (classify_stage) begin
      classify_retx <= !new_data;
      classify_lost <= !request_new_ctx && stored_valid && (stored.ndi == request.ndi) && mismatch;
      classify_hw_old <= new_data ? '0 : stored.hw;
      classify_hw_new <= new_data ? request.hw : hw_max;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else if (classify_stage) begin
      entry_valid[request_ctx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (classify_stage) begin
      entry[request_ctx]    <= request;
      entry[request_ctx].hw <= new_data ? request.hw : hw_max;
    end
  end

  // ---------------------------------------------------------------------------
  // Write-back reports
  // ---------------------------------------------------------------------------

  // The report is registered once, and the slot's wb_done and the context's
  // readable bit change at the same edge, so a fill never sees one without
  // the other.
  logic                 wb_report;
  job_tag_t             wb_job;
  logic                 wb_failed;
  logic     [CTX_W-1:0] wb_ctx;
  logic                 wb_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_report <= 1'b0;
    end else begin
      wb_report <= harq.wb_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (harq.wb_valid) begin
      wb_job    <= harq.wb_job;
      wb_failed <= harq.wb_failed;
    end
  end

  assign wb_ctx      = slot_ctx[tag_slot(wb_job)];
  assign wb_clear    = wb_report && wb_failed && (last_fill[wb_ctx] == wb_job);
  assign wb_set      = wb_report;
  assign wb_set_slot = tag_slot(wb_job);

  // ---------------------------------------------------------------------------
  // Fill order
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_LOOKUP,
    FILL_CHECK,
    FILL_ANSWER
  } fill_state_t;

  fill_state_t                 fill_state;
  job_tag_t                    fill_job;
  logic        [   SLOT_W-1:0] fill_slot;
  logic        [    CTX_W-1:0] fill_ctx;
  logic        [   SLOT_W-1:0] fill_age;
  logic        [JOB_SLOTS-1:0] blocking;
  logic                        blocked;
  logic                        fill_readable;
  logic                        fill_retx;
  logic                        fill_lost_setup;

  assign fill_slot = tag_slot(fill_job);
  assign fill_age  = fill_slot - oldest_slot;

  // Earlier jobs on the same context that still owe write-back responses
  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      blocking[s] = slot_pending[s] && (slot_ctx[s] == fill_ctx)
          && (SLOT_W'(SLOT_W'(s) - oldest_slot) < fill_age);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_state <= FILL_IDLE;
    end else begin
      unique case (fill_state)
        FILL_IDLE:   if (harq.fill_req) fill_state <= FILL_LOOKUP;
        FILL_LOOKUP: fill_state <= FILL_CHECK;
        FILL_CHECK:  fill_state <= FILL_ANSWER;
        FILL_ANSWER: fill_state <= blocked ? FILL_CHECK : FILL_IDLE;
        default:     fill_state <= FILL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fill_state == FILL_IDLE) begin
      fill_job <= harq.fill_job;
    end
    if (fill_state == FILL_LOOKUP) begin
      fill_ctx        <= slot_ctx[fill_slot];
      fill_retx       <= slot_retx[fill_slot];
      fill_lost_setup <= slot_lost[fill_slot];
    end
    if (fill_state == FILL_CHECK) begin
      blocked       <= |blocking;
      fill_readable <= readable[fill_ctx];
    end
  end

  assign harq.fill_ack    = (fill_state == FILL_ANSWER) && !blocked;
  assign harq.fill_as_new = !fill_retx || !fill_readable;
  assign harq.fill_lost   = fill_lost_setup || (fill_retx && !fill_readable);

  // ---------------------------------------------------------------------------
  // Readable state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      readable <= '0;
      for (int i = 0; i < HARQ_CTX; i++) begin
        last_fill[i] <= '0;
      end
    end else begin
      if (wb_clear) begin
        readable[wb_ctx] <= 1'b0;
      end
      if (harq.fill_ack) begin
        readable[fill_ctx]  <= 1'b1;
        last_fill[fill_ctx] <= fill_job;
      end
    end
  end

endmodule
